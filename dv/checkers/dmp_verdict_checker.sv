// Verdict stage checker

module dmp_verdict_checker
  import dmp_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   rmw_verdict_result_valid_s9,
    input dmp_frame_result_t                      rmw_verdict_result_s9,
    input logic              [NUM_PORTS-1:0]      hold_valid_q,
    input logic              [NUM_PORTS-1:0]      hold_release,
    input logic              [NUM_PORTS-1:0]      hold_capture,
    input logic              [NUM_PORTS-1:0]      verdict_valid,
    input logic              [NUM_PORTS-1:0][1:0] verdict_action
);

  // Slot wait is bounded by the slot period
  a_slot_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_verdict_result_valid_s9 |-> rmw_verdict_result_s9.slot_wait <= SLOT_W'(HOST_SLOT));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // A new result never lands on a waiting one
    a_no_hold_overrun :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_capture[port] |-> !hold_valid_q[port] || hold_release[port]);

    // Verdicts are single-cycle pulses
    a_verdict_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_valid[port] |=> !verdict_valid[port]);

    // The reserved action never leaves the block
    a_action_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_valid[port] |-> verdict_action[port] != 2'(ACTION_RESERVED));
  end

endmodule

bind dmp_verdict dmp_verdict_checker u_verdict_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .rmw_verdict_result_valid_s9(rmw_verdict_result_valid_s9),
    .rmw_verdict_result_s9      (rmw_verdict_result_s9),
    .hold_valid_q               (hold_valid_q),
    .hold_release               (hold_release),
    .hold_capture               (hold_capture),
    .verdict_valid              (verdict_valid),
    .verdict_action             (verdict_action)
);
