// HSR/PRP testbench classes

package dmp_hsr_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;
  import dmp_hsr_model_pkg::*;

  `include "dmp_hsr_tap_driver.svh"
  `include "dmp_hsr_host.svh"
  `include "dmp_hsr_monitor.svh"
  `include "dmp_hsr_coverage.svh"
  `include "dmp_hsr_env.svh"

endpackage
