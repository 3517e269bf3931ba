// HSR/PRP corner-case testbench

module tb_hsr_corner;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;
  import dmp_hsr_tb_pkg::*;
  import dmp_hsr_corner_tests_pkg::*;

  `include "dmp_hsr_tb_dut.svh"

  // Run the test named by +TEST
  initial begin
    string name;
    dmp_hsr_env env;
    dmp_hsr_corner_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "hsr_corner_adjacent_slots";
    env = new(tb_if, name);
    env.model.stamp_unit = STAMP_UNIT;
    test = create_corner_test(name, env);
    if (test == null) begin
      $display("TEST FAILED unknown test %s", name);
      $finish;
    end
    $display("[0] test %s", name);
    test.run();
    $finish;
  end

endmodule
