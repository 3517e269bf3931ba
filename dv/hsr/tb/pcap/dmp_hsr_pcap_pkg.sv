// Capture writer and tshark cross-check

package dmp_hsr_pcap_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;
  import dmp_hsr_publishers_pkg::*;

  `include "dmp_hsr_pcap_writer.svh"
  `include "dmp_hsr_tshark_check.svh"

endpackage
