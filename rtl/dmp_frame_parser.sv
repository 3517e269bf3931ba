// Frame parser and BER field walker

module dmp_frame_parser
  import dmp_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_parser_ready,
    input  logic      [     TOD_W-1:0] tod_ns,
    input  logic                       tap_tvalid,
    input  logic      [TAP_DATA_W-1:0] tap_tdata,
    input  logic      [TAP_KEEP_W-1:0] tap_tkeep,
    input  logic                       tap_tlast,
    input  logic                       tap_tuser,
    output logic                       parser_sched_valid_p2,
    output dmp_desc_t                  parser_sched_desc_p2,
    output logic                       parser_regs_overrun
);

  assign parser_sched_valid_p2 = 1'b0;
  assign parser_sched_desc_p2  = '0;
  assign parser_regs_overrun   = 1'b0;

endmodule
