// Time-step detector checker

module dmp_tc_step_detect_checker
  import dmp_tc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [     TOD_W-1:0] tod_ns,
    input logic [APB_DATA_W-1:0] regs_step_min,
    input logic [APB_DATA_W-1:0] regs_step_max,
    input logic [   EPOCH_W-1:0] step_units_epoch_q,
    input logic                  step_regs_detected_q,
    input logic                  previous_valid_q,
    input logic                  step
);

  logic             reference_valid_q;
  logic [TOD_W-1:0] reference_tod_q;
  logic [TOD_W-1:0] reference_difference;
  logic             reference_step;

  // Redo the step rule with one 64-bit subtract
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_valid_q <= 1'b0;
    end else begin
      reference_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    reference_tod_q <= tod_ns;
  end

  assign reference_difference = tod_ns - reference_tod_q;
  assign reference_step = reference_valid_q
      && ((reference_difference < TOD_W'(regs_step_min))
          || (reference_difference > TOD_W'(regs_step_max)));

  // The split compare agrees with the plain one
  a_step_reference :
  assert property (@(posedge clk) disable iff (!rst_n) step == reference_step);

  a_no_step_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !previous_valid_q |-> !step);

  // Epoch and pulse follow the step one cycle later
  a_epoch_advance :
  assert property (@(posedge clk) disable iff (!rst_n) step_units_epoch_q == $past(
      step_units_epoch_q
  ) + EPOCH_W'($past(
      step
  )));

  a_detected_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) step_regs_detected_q == $past(step));

  a_epoch_moves_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (step_units_epoch_q != $past(
      step_units_epoch_q
  )) == step_regs_detected_q);

endmodule

bind dmp_tc_step_detect dmp_tc_step_detect_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tod_ns              (tod_ns),
    .regs_step_min       (regs_step_min),
    .regs_step_max       (regs_step_max),
    .step_units_epoch_q  (step_units_epoch_q),
    .step_regs_detected_q(step_regs_detected_q),
    .previous_valid_q    (previous_valid_q),
    .step                (step)
);
