// Corner-case testbench

module tb_corner;

  timeunit 1ps; timeprecision 1ps;

  import dmp_tb_pkg::*;
  import dmp_corner_tests_pkg::*;

  `include "dmp_tb_dut.svh"

  // Run the test named by +TEST
  initial begin
    string name;
    dmp_env env;
    dmp_corner_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "corner_optional_fields";
    env  = new(tb_if, name);
    test = create_corner_test(name, env);
    if (test == null) begin
      $display("TEST FAILED unknown test %s", name);
    end else begin
      $display("[0] test %s", name);
      test.run();
    end
    $finish;
  end

endmodule
