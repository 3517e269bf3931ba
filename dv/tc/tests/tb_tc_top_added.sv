// Transparent-clock top-level testbench for the added tests

module tb_tc_top_added;

  timeunit 1ps; timeprecision 1ps;

  import dmp_tc_tb_pkg::*;
  import dmp_tc_top_tests_pkg::*;
  import dmp_tc_top_added_tests_pkg::*;

  logic clk = 1'b0;

  // 80 MHz
  always #6250 clk = ~clk;

  dmp_tc_tb_if tb_if (.clk(clk));

  dmp_tc_top dut (
      .clk           (clk),
      .rst_n         (tb_if.rst_n),
      .tod_ns        (tb_if.tod_ns),
      .rx_tvalid     (tb_if.rx_tvalid),
      .rx_tdata      (tb_if.rx_tdata),
      .rx_tkeep      (tb_if.rx_tkeep),
      .rx_tlast      (tb_if.rx_tlast),
      .rx_tuser      (tb_if.rx_tuser),
      .rx_offset     (tb_if.rx_offset),
      .stamp_valid   (tb_if.stamp_valid),
      .stamp         (tb_if.stamp),
      .tx_in_tvalid  (tb_if.tx_in_tvalid),
      .tx_in_tdata   (tb_if.tx_in_tdata),
      .tx_in_tkeep   (tb_if.tx_in_tkeep),
      .tx_in_tlast   (tb_if.tx_in_tlast),
      .tx_in_tuser   (tb_if.tx_in_tuser),
      .tx_in_sideband(tb_if.tx_in_sideband),
      .tx_in_tready  (tb_if.tx_in_tready),
      .tx_out_tvalid (tb_if.tx_out_tvalid),
      .tx_out_tdata  (tb_if.tx_out_tdata),
      .tx_out_tkeep  (tb_if.tx_out_tkeep),
      .tx_out_tlast  (tb_if.tx_out_tlast),
      .tx_out_tuser  (tb_if.tx_out_tuser),
      .tx_out_tready (tb_if.tx_out_tready),
      .tx_out_offset (tb_if.tx_out_offset),
      .ready         (tb_if.ready),
      .psel          (tb_if.psel),
      .penable       (tb_if.penable),
      .pwrite        (tb_if.pwrite),
      .paddr         (tb_if.paddr),
      .pwdata        (tb_if.pwdata),
      .pstrb         (tb_if.pstrb),
      .pprot         (tb_if.pprot),
      .prdata        (tb_if.prdata),
      .pready        (tb_if.pready),
      .pslverr       (tb_if.pslverr),
      .irq           (tb_if.irq)
  );

  // Run the test named by +TEST
  initial begin
    string name;
    dmp_tc_env env;
    dmp_tc_top_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "tc_top_domain_capture";
    env  = new(tb_if, name);
    test = create_added_test(name, env);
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
