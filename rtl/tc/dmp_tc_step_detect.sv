// Time-step detector and epoch

module dmp_tc_step_detect
  import dmp_tc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     TOD_W-1:0] tod_ns,
    input  logic [APB_DATA_W-1:0] regs_step_min,
    input  logic [APB_DATA_W-1:0] regs_step_max,
    output logic [   EPOCH_W-1:0] step_units_epoch_q,
    output logic                  step_regs_detected_q
);

  localparam int unsigned HALF_W = TOD_W / 2;
  localparam int unsigned SUM_W = HALF_W + 2;

  // Previous time of day
  logic              previous_valid_q;
  logic [HALF_W-1:0] previous_low_q;
  logic [HALF_W-1:0] previous_high_q;
  logic [HALF_W-1:0] previous_high_next_q;

  // Low half difference against the bounds
  logic [HALF_W-1:0] tod_low;
  logic [HALF_W-1:0] tod_high;
  logic [HALF_W-1:0] previous_low_inverted;
  logic [HALF_W-1:0] tod_low_inverted;
  logic [HALF_W-1:0] min_inverted;
  logic [HALF_W-1:0] below_majority;
  logic [HALF_W-1:0] above_majority;
  logic              low_borrow;
  logic [ SUM_W-1:0] below_save;
  logic [ SUM_W-1:0] below_carry;
  logic [ SUM_W-1:0] below_sum;
  logic [ SUM_W-1:0] above_save;
  logic [ SUM_W-1:0] above_carry;
  logic [ SUM_W-1:0] above_sum;
  logic              below_min;
  logic              above_max;
  logic              high_zero;
  logic              step;

  assign tod_low  = tod_ns[HALF_W-1:0];
  assign tod_high = tod_ns[TOD_W-1:HALF_W];

  // Keep the previous sample and its high half plus one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
    end else begin
      previous_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    previous_low_q       <= tod_low;
    previous_high_q      <= tod_high;
    previous_high_next_q <= tod_high + HALF_W'(1);
  end

  // The 64-bit difference is split at bit 32. Its high half is zero exactly
  // when the high halves differ by the low half's borrow, which needs only
  // equality checks. Both bounds are 32 bits, so a nonzero high half is
  // always above the maximum.
  assign low_borrow = tod_low < previous_low_q;
  assign high_zero  = low_borrow ? (tod_high == previous_high_next_q) : (tod_high == previous_high_q);

  // Compare the low difference with each bound through one carry-save stage,
  // so a single carry chain separates tod_ns from the flops. below_sum is
  // tod - previous - min + 2^33, and above_sum is max - tod + previous + 2^32.
  assign previous_low_inverted = ~previous_low_q;
  assign tod_low_inverted = ~tod_low;
  assign min_inverted = ~regs_step_min;

  assign below_majority = (tod_low & previous_low_inverted) | (tod_low & min_inverted)
      | (previous_low_inverted & min_inverted);
  assign below_save = {2'b00, tod_low ^ previous_low_inverted ^ min_inverted};
  assign below_carry = {1'b0, below_majority, 1'b0};
  assign below_sum = below_save + below_carry + SUM_W'(2);

  assign above_majority = (regs_step_max & tod_low_inverted) | (regs_step_max & previous_low_q)
      | (tod_low_inverted & previous_low_q);
  assign above_save = {2'b00, regs_step_max ^ tod_low_inverted ^ previous_low_q};
  assign above_carry = {1'b0, above_majority, 1'b0};
  assign above_sum = above_save + above_carry + SUM_W'(1);

  // Read the signs, shifted by the borrow
  assign below_min = low_borrow ? (below_sum[SUM_W-1:SUM_W-2] == 2'b00) : !below_sum[SUM_W-1];
  assign above_max = low_borrow ? !above_sum[SUM_W-1] : (above_sum[SUM_W-1:SUM_W-2] == 2'b00);

  assign step = previous_valid_q && (!high_zero || below_min || above_max);

  // Count steps into the epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_units_epoch_q   <= '0;
      step_regs_detected_q <= 1'b0;
    end else begin
      step_units_epoch_q   <= step_units_epoch_q + EPOCH_W'(step);
      step_regs_detected_q <= step;
    end
  end

endmodule
