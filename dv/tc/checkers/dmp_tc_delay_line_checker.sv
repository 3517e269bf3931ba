// Transmit delay line checker

module dmp_tc_delay_line_checker
  import dmp_tc_pkg::*;
#(
    parameter int unsigned DEPTH   = DELAY_LINE_BEATS,
    parameter int unsigned LATENCY = DELAY_CYCLES
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         corrector_line_write,
    input logic                         line_in_tready,
    input logic                         corrector_line_known,
    input logic                         corrector_line_correct,
    input logic                         correction_line_ready,
    input logic                         out_tvalid,
    input logic                         out_tready,
    input logic [  $clog2(DEPTH+1)-1:0] fill_q,
    input logic [  $clog2(DEPTH+1)-1:0] held_q,
    input logic                         ready_q,
    input logic                         out_valid_q,
    input logic                         out_abort_q,
    input logic                         move,
    input logic                         head_cf,
    input logic                         head_fcs,
    input logic                         head_last,
    input logic                         has_next,
    input logic                         has_after,
    input logic                         next_last,
    input logic [$clog2(LATENCY-1)-1:0] head_age,
    input logic [$clog2(LATENCY-1)-1:0] next_age,
    input logic [$clog2(LATENCY-1)-1:0] after_age
);

  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned AGE_W = $clog2(LATENCY - 1);

  logic first_cycle_q;
  logic fcs_waited_ok;

  // Mark the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle_q <= 1'b1;
    end else begin
      first_cycle_q <= 1'b0;
    end
  end

  // The tlast or the second beat behind the head has aged a cycle
  assign fcs_waited_ok = head_last || (has_next && next_last && next_age != '0) ||
      (has_next && !next_last && has_after && after_age != '0);

  // Occupancy
  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= FILL_W'(DEPTH));

  slots_within_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q == fill_q + FILL_W'(out_valid_q && !out_abort_q));

  ready_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_in_tready |-> held_q < FILL_W'(DEPTH));

  ready_whenever_room :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q == (held_q < FILL_W'(DEPTH)));

  write_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) corrector_line_write |-> line_in_tready);

  // Null abort beat from the first cycle after reset until the MAC takes it
  abort_offered_first :
  assert property (@(posedge clk) disable iff (!rst_n) first_cycle_q |-> out_tvalid && out_abort_q);

  abort_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_abort_q && out_tvalid && !out_tready |=> out_abort_q && out_tvalid);

  abort_only_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cycle_q && !$past(
      out_abort_q
  ) |-> !out_abort_q);

  // Release rules of the head
  move_only_at_age :
  assert property (@(posedge clk) disable iff (!rst_n) move |-> head_age == AGE_W'(LATENCY - 2));

  move_only_when_output_free :
  assert property (@(posedge clk) disable iff (!rst_n) move |-> !out_valid_q || out_tready);

  move_with_fcs_room :
  assert property (@(posedge clk) disable iff (!rst_n) move && head_fcs |-> fcs_waited_ok);

  cf_moves_decided :
  assert property (@(posedge clk) disable iff (!rst_n) move && head_cf |-> corrector_line_known);

  cf_moves_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      move && head_cf && corrector_line_correct |-> correction_line_ready);

  // No idle cycle once the head may leave
  move_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_q != '0 && head_age == AGE_W'(LATENCY - 2) && (!out_valid_q || out_tready) &&
      (!head_fcs || fcs_waited_ok) &&
      (!head_cf || (corrector_line_known && (!corrector_line_correct || correction_line_ready)))
      |-> move);

  // Stream rules at the output
  output_stable_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid && !out_tready |=> out_tvalid);

endmodule

bind dmp_tc_delay_line dmp_tc_delay_line_checker #(
    .DEPTH  (DEPTH),
    .LATENCY(LATENCY)
) u_delay_line_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .corrector_line_write  (corrector_line_write),
    .line_in_tready        (line_in_tready),
    .corrector_line_known  (corrector_line_known),
    .corrector_line_correct(corrector_line_correct),
    .correction_line_ready (correction_line_ready),
    .out_tvalid            (out_tvalid),
    .out_tready            (out_tready),
    .fill_q                (fill_q),
    .held_q                (held_q),
    .ready_q               (ready_q),
    .out_valid_q           (out_valid_q),
    .out_abort_q           (out_abort_q),
    .move                  (move),
    .head_cf               (head.cf),
    .head_fcs              (head.fcs),
    .head_last             (head.last),
    .has_next              (has_next),
    .has_after             (has_after),
    .next_last             (next.last),
    .head_age              (age_q[read_index_q]),
    .next_age              (age_q[next_index]),
    .after_age             (age_q[after_index])
);
