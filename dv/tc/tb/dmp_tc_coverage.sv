// Transparent-clock port cover points

module dmp_tc_coverage
  import dmp_tc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] rx_tvalid,
    input logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep,
    input logic [NUM_PORTS-1:0] rx_tlast,
    input logic [NUM_PORTS-1:0] rx_tuser,
    input logic [NUM_PORTS-1:0] stamp_valid,
    input dmp_tc_stamp_t [NUM_PORTS-1:0] stamp,
    input logic [NUM_PORTS-1:0] tx_in_tvalid,
    input logic [NUM_PORTS-1:0] tx_in_tlast,
    input logic [NUM_PORTS-1:0] tx_in_tuser,
    input dmp_tc_sideband_t [NUM_PORTS-1:0] tx_in_sideband,
    input logic [NUM_PORTS-1:0] tx_in_tready,
    input logic [NUM_PORTS-1:0] tx_out_tvalid,
    input logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_out_tkeep,
    input logic [NUM_PORTS-1:0] tx_out_tlast,
    input logic [NUM_PORTS-1:0] tx_out_tuser,
    input logic [NUM_PORTS-1:0] tx_out_tready,
    input logic ready,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  // Per-cycle summaries over the eight ports
  logic stamp_any;
  logic stamp_invalid;
  logic [1:0] stamp_class;
  logic null_abort_taken;
  logic first_beat_stalled;
  logic correction_stall;
  logic odd_last_beat;
  logic output_error;
  logic input_backpressure;
  logic tap_error;
  logic ready_previous;
  logic first_cycle;
  logic [NUM_PORTS-1:0] out_in_frame;

  always_comb begin
    stamp_any = |stamp_valid;
    stamp_invalid = 1'b0;
    stamp_class = 2'd0;
    null_abort_taken = 1'b0;
    first_beat_stalled = 1'b0;
    correction_stall = 1'b0;
    odd_last_beat = 1'b0;
    output_error = 1'b0;
    input_backpressure = 1'b0;
    tap_error = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (stamp_valid[p] && !stamp[p].valid) stamp_invalid = 1'b1;
      if (stamp_valid[p] && stamp[p].valid) stamp_class = stamp[p].msg_class;
      if (tx_out_tvalid[p] && tx_out_tready[p] && tx_out_tkeep[p] == 2'b00 && tx_out_tlast[p])
        null_abort_taken = 1'b1;
      if (tx_out_tvalid[p] && !tx_out_tready[p] && !out_in_frame[p]) first_beat_stalled = 1'b1;
      if (tx_out_tvalid[p] && !tx_out_tready[p] && out_in_frame[p]) correction_stall = 1'b1;
      if (tx_out_tvalid[p] && tx_out_tlast[p] && tx_out_tkeep[p] == 2'b01) odd_last_beat = 1'b1;
      if (tx_out_tvalid[p] && tx_out_tready[p] && tx_out_tlast[p] && tx_out_tuser[p] &&
          tx_out_tkeep[p] != 2'b00)
        output_error = 1'b1;
      if (tx_in_tvalid[p] && !tx_in_tready[p] && ready) input_backpressure = 1'b1;
      if (rx_tvalid[p] && rx_tuser[p]) tap_error = 1'b1;
    end
  end

  // Output frame state, for first beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_in_frame   <= '0;
      ready_previous <= 1'b0;
    end else begin
      ready_previous <= ready;
      for (int p = 0; p < NUM_PORTS; p++)
      if (tx_out_tvalid[p] && tx_out_tready[p]) out_in_frame[p] <= !tx_out_tlast[p];
    end
  end

  assign first_cycle = ready && !ready_previous;

  covergroup tc_port_cg @(posedge clk);
    option.per_instance = 1;
    stamp_cp: coverpoint {
      stamp_any, stamp_invalid
    } {
      bins valid_stamp = {2'b10}; bins invalid_stamp = {2'b11};
    }
    stamp_class_cp: coverpoint stamp_class iff (stamp_any && !stamp_invalid) {
      bins other = {2'd0}; bins event_message = {2'd1}; bins general = {2'd2};
    }
    abort_cp: coverpoint null_abort_taken {bins taken = {1'b1};}
    first_stall_cp: coverpoint first_beat_stalled {bins stalled = {1'b1};}
    frame_stall_cp: coverpoint correction_stall {bins stalled = {1'b1};}
    odd_cp: coverpoint odd_last_beat {bins odd = {1'b1};}
    error_cp: coverpoint output_error {bins errored = {1'b1};}
    backpressure_cp: coverpoint input_backpressure {bins held = {1'b1};}
    tap_error_cp: coverpoint tap_error {bins errored = {1'b1};}
  endgroup

  covergroup tc_apb_cg @(posedge clk);
    option.per_instance = 1;
    access_cp: coverpoint {
      pwrite, pslverr
    } iff (psel && penable && pready) {
      bins read = {2'b00};
      bins read_error = {2'b01};
      bins write = {2'b10};
      bins write_error = {2'b11};
    }
    first_cycle_cp: coverpoint first_cycle && psel && penable && pready {bins access = {1'b1};}
    irq_cp: coverpoint irq {bins high = {1'b1}; bins low = {1'b0};}
  endgroup

  tc_port_cg port_coverage = new();
  tc_apb_cg  apb_coverage = new();

endmodule

bind dmp_tc_top dmp_tc_coverage coverage (.*);
