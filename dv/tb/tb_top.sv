// Top-level testbench

module tb_top;

  timeunit 1ps; timeprecision 1ps;

  import dmp_tb_pkg::*;
  import dmp_top_tests_pkg::*;

  `include "dmp_tb_dut.svh"

  // Run the test named by +TEST
  initial begin
    string name;
    dmp_env env;
    dmp_top_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "top_smoke";
    env  = new(tb_if, name);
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
