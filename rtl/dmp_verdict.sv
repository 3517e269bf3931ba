// Verdict and action stage

module dmp_verdict
  import dmp_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              rmw_verdict_result_valid_s9,
    input  dmp_frame_result_t                                 rmw_verdict_result_s9,
    input  dmp_action_e       [NUM_REASONS-1:0]               regs_verdict_action,
    input  logic                                              regs_units_count_clear,
    output logic              [  NUM_PORTS-1:0]               verdict_valid,
    output logic              [  NUM_PORTS-1:0][ACTION_W-1:0] verdict_action,
    output logic              [  NUM_PORTS-1:0][REASON_W-1:0] verdict_reason,
    output logic              [  NUM_PORTS-1:0]               verdict_hit,
    output logic              [  NUM_PORTS-1:0][   SUB_W-1:0] verdict_sub_id,
    output logic              [  NUM_PORTS-1:0][   TOD_W-1:0] verdict_timestamp,
    output logic              [NUM_REASONS-1:0][ COUNT_W-1:0] verdict_regs_reason_count,
    output logic              [  NUM_PORTS-1:0][ COUNT_W-1:0] verdict_regs_port_count
);

  // A result leaves S9 in cycle t0 + 13 + w and waits 8 - w cycles here
  localparam int unsigned SHARED_STAGES = 10;
  localparam int unsigned EQUALIZE_BASE = VERDICT_LATENCY - PARSE_CYCLES - SCHEDULE_CYCLES
      - SHARED_STAGES - 1;

  typedef struct packed {
    dmp_action_e      action;
    dmp_reason_e      reason;
    logic             hit;
    logic [SUB_W-1:0] sub_id;
    logic [TOD_W-1:0] timestamp;
  } hold_entry_t;

  dmp_action_e                             result_action_s9;
  hold_entry_t                             result_entry_s9;

  logic        [NUM_PORTS-1:0]             hold_valid_q;
  logic        [NUM_PORTS-1:0][SLOT_W-1:0] hold_count_q;
  hold_entry_t [NUM_PORTS-1:0]             hold_entry_q;
  logic        [NUM_PORTS-1:0]             hold_release;
  logic        [NUM_PORTS-1:0]             hold_capture;

  // Map the reason to its action, reserved value drops
  always_comb begin
    result_action_s9 = regs_verdict_action[rmw_verdict_result_s9.reason];
    if (result_action_s9 == ACTION_RESERVED) begin
      result_action_s9 = ACTION_DROP;
    end
  end

  assign result_entry_s9 = '{
          action: result_action_s9,
          reason: rmw_verdict_result_s9.reason,
          hit: rmw_verdict_result_s9.hit,
          sub_id: rmw_verdict_result_s9.sub_id,
          timestamp: rmw_verdict_result_s9.timestamp
      };

  // Per-port equalization and output registers
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign hold_capture[port] = rmw_verdict_result_valid_s9
        && (rmw_verdict_result_s9.port == PORT_W'(port));
    assign hold_release[port] = hold_valid_q[port] && (hold_count_q[port] == '0);

    // Track the holding slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[port] <= 1'b0;
        hold_count_q[port] <= '0;
      end else if (hold_capture[port]) begin
        hold_valid_q[port] <= 1'b1;
        hold_count_q[port] <= SLOT_W'(EQUALIZE_BASE) - rmw_verdict_result_s9.slot_wait;
      end else if (hold_release[port]) begin
        hold_valid_q[port] <= 1'b0;
      end else if (hold_valid_q[port]) begin
        hold_count_q[port] <= hold_count_q[port] - 1'b1;
      end
    end

    // Hold the result data
    always_ff @(posedge clk) begin
      if (hold_capture[port]) begin
        hold_entry_q[port] <= result_entry_s9;
      end
    end

    // Drive the verdict, zero between pulses
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        verdict_valid[port]     <= 1'b0;
        verdict_action[port]    <= '0;
        verdict_reason[port]    <= '0;
        verdict_hit[port]       <= 1'b0;
        verdict_sub_id[port]    <= '0;
        verdict_timestamp[port] <= '0;
      end else if (hold_release[port]) begin
        verdict_valid[port]     <= 1'b1;
        verdict_action[port]    <= hold_entry_q[port].action;
        verdict_reason[port]    <= hold_entry_q[port].reason;
        verdict_hit[port]       <= hold_entry_q[port].hit;
        verdict_sub_id[port]    <= hold_entry_q[port].sub_id;
        verdict_timestamp[port] <= hold_entry_q[port].timestamp;
      end else if (verdict_valid[port]) begin
        verdict_valid[port]     <= 1'b0;
        verdict_action[port]    <= '0;
        verdict_reason[port]    <= '0;
        verdict_hit[port]       <= 1'b0;
        verdict_sub_id[port]    <= '0;
        verdict_timestamp[port] <= '0;
      end
    end

    // Count verdicts per port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        verdict_regs_port_count[port] <= '0;
      end else if (regs_units_count_clear) begin
        verdict_regs_port_count[port] <= '0;
      end else if (hold_capture[port]) begin
        verdict_regs_port_count[port] <= verdict_regs_port_count[port] + 1'b1;
      end
    end
  end

  // Count verdicts per reason, at most one result per cycle
  for (genvar reason = 0; reason < NUM_REASONS; reason++) begin : g_reason
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        verdict_regs_reason_count[reason] <= '0;
      end else if (regs_units_count_clear) begin
        verdict_regs_reason_count[reason] <= '0;
      end else if (rmw_verdict_result_valid_s9
          && (rmw_verdict_result_s9.reason == dmp_reason_e'(reason))) begin
        verdict_regs_reason_count[reason] <= verdict_regs_reason_count[reason] + 1'b1;
      end
    end
  end

endmodule
