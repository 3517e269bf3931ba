// Capture file writer and tshark cross-check

package dmp_pcap_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_ref_model_pkg::*;

  `include "dmp_pcap_writer.svh"
  `include "dmp_tshark_check.svh"

endpackage
