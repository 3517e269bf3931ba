// HSR/PRP top-level testbench

module tb_hsr_top;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;
  import dmp_hsr_tb_pkg::*;
  import dmp_hsr_top_tests_pkg::*;

  `include "dmp_hsr_tb_dut.svh"

  // Run the test named by +TEST
  initial begin
    string name;
    dmp_hsr_env env;
    dmp_hsr_top_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "hsr_top_smoke";
    env = new(tb_if, name);
    env.model.stamp_unit = STAMP_UNIT;
    test = create_test(name, env);
    if (test == null) begin
      $display("TEST FAILED unknown test %s", name);
      $finish;
    end
    $display("[0] test %s", name);
    env.start();
    test.body();
    env.finish();
    $finish;
  end

endmodule
