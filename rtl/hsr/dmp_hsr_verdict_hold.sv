// Verdict holding lanes

module dmp_hsr_verdict_hold
  import dmp_hsr_pkg::*;
#(
    parameter int unsigned LANES     = 1,
    parameter int unsigned FIELDS_W  = 1,
    parameter int unsigned HOLD_BASE = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [   LANES-1:0]               result_capture,
    input  logic [  WAIT_W-1:0]               result_slot_wait,
    input  logic [FIELDS_W-1:0]               result_fields,
    output logic [   LANES-1:0]               verdict_valid,
    output logic [   LANES-1:0][FIELDS_W-1:0] verdict_fields
);

  logic [LANES-1:0]               hold_release;
  logic [LANES-1:0]               hold_valid_q;
  logic [LANES-1:0][  WAIT_W-1:0] hold_count_q;
  logic [LANES-1:0][FIELDS_W-1:0] hold_fields_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign hold_release[lane] = hold_valid_q[lane] && (hold_count_q[lane] == '0);

    // Count down to the release edge
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[lane] <= 1'b0;
        hold_count_q[lane] <= '0;
      end else if (result_capture[lane]) begin
        hold_valid_q[lane] <= 1'b1;
        hold_count_q[lane] <= WAIT_W'(HOLD_BASE) - result_slot_wait;
      end else if (hold_release[lane]) begin
        hold_valid_q[lane] <= 1'b0;
      end else if (hold_valid_q[lane]) begin
        hold_count_q[lane] <= hold_count_q[lane] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_fields_q[lane] <= '0;
      end else if (result_capture[lane]) begin
        hold_fields_q[lane] <= result_fields;
      end
    end

    // Drive the verdict, zero between pulses
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        verdict_valid[lane]  <= 1'b0;
        verdict_fields[lane] <= '0;
      end else if (hold_release[lane]) begin
        verdict_valid[lane]  <= 1'b1;
        verdict_fields[lane] <= hold_fields_q[lane];
      end else if (verdict_valid[lane]) begin
        verdict_valid[lane]  <= 1'b0;
        verdict_fields[lane] <= '0;
      end
    end
  end

endmodule
