// IED publisher models

package dmp_ied_pkg;

  timeunit 1ps; timeprecision 1ps;

  `include "dmp_ied_frame.svh"
  `include "dmp_ied_publisher.svh"

endpackage
