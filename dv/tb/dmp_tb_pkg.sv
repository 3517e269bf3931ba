// Testbench classes

package dmp_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_ref_model_pkg::*;

  `include "dmp_goose_frame.svh"
  `include "dmp_ptp_model.svh"
  `include "dmp_tap_driver.svh"
  `include "dmp_host.svh"
  `include "dmp_scoreboard.svh"
  `include "dmp_env.svh"

endpackage
