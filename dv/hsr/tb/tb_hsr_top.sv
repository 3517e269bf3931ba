// HSR/PRP top-level testbench

module tb_hsr_top;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_tb_pkg::*;
  import dmp_hsr_top_tests_pkg::*;

  logic clk = 1'b0;

  // 80 MHz
  always #6250 clk = ~clk;

  dmp_hsr_tb_if tb_if (.clk(clk));

  dmp_hsr_top dut (
      .clk                  (clk),
      .rst_n                (tb_if.rst_n),
      .tap_tvalid           (tb_if.tap_tvalid),
      .tap_tdata            (tb_if.tap_tdata),
      .tap_tkeep            (tb_if.tap_tkeep),
      .tap_tlast            (tb_if.tap_tlast),
      .tap_tuser            (tb_if.tap_tuser),
      .verdict_head_valid   (tb_if.verdict_head_valid),
      .verdict_head_forward (tb_if.verdict_head_forward),
      .verdict_head_reason  (tb_if.verdict_head_reason),
      .verdict_end_valid    (tb_if.verdict_end_valid),
      .verdict_end_dest     (tb_if.verdict_end_dest),
      .verdict_end_edit     (tb_if.verdict_end_edit),
      .verdict_end_reason   (tb_if.verdict_end_reason),
      .verdict_end_seq      (tb_if.verdict_end_seq),
      .verdict_end_lsdu_size(tb_if.verdict_end_lsdu_size),
      .ready                (tb_if.ready),
      .psel                 (tb_if.psel),
      .penable              (tb_if.penable),
      .pwrite               (tb_if.pwrite),
      .paddr                (tb_if.paddr),
      .pwdata               (tb_if.pwdata),
      .pstrb                (tb_if.pstrb),
      .pprot                (tb_if.pprot),
      .prdata               (tb_if.prdata),
      .pready               (tb_if.pready),
      .pslverr              (tb_if.pslverr),
      .irq                  (tb_if.irq)
  );

  // Run the test named by +TEST
  initial begin
    string name;
    dmp_hsr_env env;
    dmp_hsr_top_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "hsr_top_smoke";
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
