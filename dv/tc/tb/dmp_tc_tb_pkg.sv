// Transparent-clock testbench classes

package dmp_tc_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_tc_pkg::*;
  import dmp_tc_model_pkg::*;

  import "DPI-C" function string dmp_tc_getenv(input string name);

  `include "dmp_tc_tod.svh"
  `include "dmp_tc_packet.svh"
  `include "dmp_tc_rx_mac.svh"
  `include "dmp_tc_tx_mac.svh"
  `include "dmp_tc_switch.svh"
  `include "dmp_tc_host.svh"
  `include "dmp_tc_pcap.svh"
  `include "dmp_tc_cover.svh"
  `include "dmp_tc_env.svh"

endpackage
