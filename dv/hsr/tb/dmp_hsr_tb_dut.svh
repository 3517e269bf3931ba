// HSR/PRP testbench clock and engine instance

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

// Shorten the age stamp unit where the bench defines DMP_HSR_STAMP_UNIT. The override is a
// defparam because the gate-level bench places the synthesized netlist here, which has no
// parameters.
`ifdef DMP_HSR_STAMP_UNIT
localparam int unsigned STAMP_UNIT = `DMP_HSR_STAMP_UNIT;
defparam dut.STAMP_UNIT = STAMP_UNIT;
`else
localparam int unsigned STAMP_UNIT = STAMP_UNIT_CYCLES;
`endif
