// HSR/PRP reset checker

module dmp_hsr_reset_checker
  import dmp_hsr_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                core_rst_n,
    input logic                ready,
    input logic [NUM_TAPS-1:0] tap_tvalid,
    input logic                psel,
    input logic                pready,
    input logic                init_active,
    input logic                flush_busy,
    input logic                read_busy,
    input logic [NUM_TAPS-1:0] parser_idle,
    input logic                tokens_pending,
    input logic                verdicts_pending
);

  // State of the last cycle before the pin fell, from flops without reset
  logic reset_pin_q;
  logic core_out_q;
  logic init_q;
  logic ready_q;
  logic flush_q;
  logic read_q;
  logic transfer_q;
  logic in_flight_q;
  logic reset_start;
  bit   reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_pin_q <= rst_n;
    core_out_q  <= core_rst_n;
    init_q      <= init_active;
    ready_q     <= ready;
    flush_q     <= flush_busy;
    read_q      <= read_busy;
    transfer_q  <= psel;
    in_flight_q <= !(&parser_idle) || tokens_pending || verdicts_pending;
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  assign reset_start = reset_seen_q && !rst_n && reset_pin_q;

  // Nothing leaves the engine until it is out of reset
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen_q && !core_rst_n |-> !ready && !pready);

  covergroup hsr_reset_cg @(posedge clk);
    option.per_instance = 1;
    state_cp: coverpoint {
      core_out_q, init_q, ready_q
    } iff (reset_start) {
      bins in_synchronizer = {3'b000, 3'b010};
      bins during_init = {3'b110};
      bins while_ready = {3'b101};
    }
    traffic_cp: coverpoint in_flight_q iff (reset_start && ready_q) {
      bins idle = {1'b0}; bins frames_in_flight = {1'b1};
    }
    flush_cp: coverpoint flush_q iff (reset_start) {bins during_flush = {1'b1};}
    read_cp: coverpoint read_q iff (reset_start) {bins read_pending = {1'b1};}
    transfer_cp: coverpoint transfer_q iff (reset_start) {bins apb_transfer = {1'b1};}
    taps_cp: coverpoint |tap_tvalid iff (reset_seen_q && !core_rst_n) {bins beats_ignored = {1'b1};}
  endgroup

  hsr_reset_cg reset_coverage = new();

endmodule

bind dmp_hsr_top dmp_hsr_reset_checker u_reset_checker (
    .clk(clk),
    .rst_n(rst_n),
    .core_rst_n(core_rst_n),
    .ready(ready),
    .tap_tvalid(tap_tvalid),
    .psel(psel),
    .pready(pready),
    .init_active(u_dup_table.u_control.init_active_q),
    .flush_busy(table_regs_flush_busy),
    .read_busy(u_regs.read_busy_q),
    .parser_idle({
      g_parser[PORT_I].u_parser.frame_start,
      g_parser[PORT_B].u_parser.frame_start,
      g_parser[PORT_A].u_parser.frame_start
    }),
    .tokens_pending  ((|u_scheduler.head_pending_q) || (|u_scheduler.end_pending_q)
                      || sched_table_token_s0.valid || table_verdict_result_s3.valid),
    .verdicts_pending((|u_verdict.u_head_hold.hold_valid_q) || (|u_verdict.u_end_hold.hold_valid_q))
);
