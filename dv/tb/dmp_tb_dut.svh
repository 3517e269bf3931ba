// Testbench clock and DUT

logic clk = 1'b0;

// 80 MHz
always #6250 clk = ~clk;

dmp_tb_if tb_if (.clk(clk));

dmp_top dut (
    .clk              (clk),
    .rst_n            (tb_if.rst_n),
    .tod_ns           (tb_if.tod_ns),
    .tap_tvalid       (tb_if.tap_tvalid),
    .tap_tdata        (tb_if.tap_tdata),
    .tap_tkeep        (tb_if.tap_tkeep),
    .tap_tlast        (tb_if.tap_tlast),
    .tap_tuser        (tb_if.tap_tuser),
    .verdict_valid    (tb_if.verdict_valid),
    .verdict_action   (tb_if.verdict_action),
    .verdict_reason   (tb_if.verdict_reason),
    .verdict_hit      (tb_if.verdict_hit),
    .verdict_sub_id   (tb_if.verdict_sub_id),
    .verdict_timestamp(tb_if.verdict_timestamp),
    .ready            (tb_if.ready),
    .psel             (tb_if.psel),
    .penable          (tb_if.penable),
    .pwrite           (tb_if.pwrite),
    .paddr            (tb_if.paddr),
    .pwdata           (tb_if.pwdata),
    .pstrb            (tb_if.pstrb),
    .pprot            (tb_if.pprot),
    .prdata           (tb_if.prdata),
    .pready           (tb_if.pready),
    .pslverr          (tb_if.pslverr),
    .irq              (tb_if.irq)
);
