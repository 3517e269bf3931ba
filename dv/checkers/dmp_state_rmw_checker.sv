// State stage checker

module dmp_state_rmw_checker
  import dmp_pkg::*;
#(
    parameter  int unsigned SUBSCRIPTIONS = NUM_SUBS,
    localparam int unsigned ADDRESS_W     = $clog2(SUBSCRIPTIONS)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_units_active,
    input logic                              init_active_q,
    input logic              [ADDRESS_W-1:0] init_address_q,
    input dmp_match_token_t                  table_rmw_token_s3,
    input logic                              token_valid_s6,
    input logic                              frame_valid_s6,
    input logic                              host_valid_s6,
    input logic              [ADDRESS_W-1:0] state_address_s6,
    input dmp_state_t                        state_view_s6,
    input logic                              state_write_s6,
    input dmp_state_t                        state_next_s6,
    input logic              [ADDRESS_W-1:0] state_address_s4,
    input logic                              state_write_s7,
    input logic              [ADDRESS_W-1:0] state_address_s7,
    input dmp_state_t                        state_next_s7,
    input dmp_state_t                        state_array_s4,
    input logic                              rmw_sup_lookup_valid_s4,
    input logic              [    SUB_W-1:0] rmw_sup_lookup_sub_id_s4,
    input logic                              rmw_sup_update_valid_s7,
    input dmp_sup_update_t                   rmw_sup_update_s7,
    input logic                              rmw_verdict_result_valid_s9,
    input dmp_frame_result_t                 rmw_verdict_result_s9,
    input logic                              rmw_regs_result_valid,
    input dmp_host_result_t                  rmw_regs_result
);

  localparam int unsigned VERDICT_DELAY = 3;
  localparam int unsigned LOOKUP_DELAY = 3;

  dmp_state_t                     shadow_q       [SUBSCRIPTIONS];
  logic       [SUBSCRIPTIONS-1:0] shadow_known_q;

  // Keep every entry as if each token acted alone at its decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known_q <= '0;
    end else if (init_active_q) begin
      shadow_known_q[init_address_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (init_active_q) begin
      shadow_q[init_address_q] <= '0;
    end else if (state_write_s6) begin
      shadow_q[state_address_s6] <= state_next_s6;
    end
  end

  // The S6 token sees the state left by every earlier token
  a_forward_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid_s6 && shadow_known_q[state_address_s6]
      |-> state_view_s6 == shadow_q[state_address_s6]);

  // The array holds every entry except the one whose write is still in S7
  a_array_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_known_q[state_address_s4]
      |-> (state_write_s7 && state_address_s7 == state_address_s4) ?
      state_next_s7 == shadow_q[state_address_s4] : state_array_s4 == shadow_q[state_address_s4]);

  // Tokens never meet the initialization pass
  a_no_token_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_units_active |-> !table_rmw_token_s3.token.valid);

  // One frame result per frame token, three cycles after S6
  a_frame_result_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid_s6 |-> ##VERDICT_DELAY rmw_verdict_result_valid_s9);

  a_frame_result_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_verdict_result_valid_s9 |-> $past(
      frame_valid_s6, VERDICT_DELAY
  ));

  // One host result per host token, one cycle after S6
  a_host_result_follows :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid_s6 |=> rmw_regs_result_valid);

  a_host_result_has_host :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_regs_result_valid |-> $past(
      host_valid_s6
  ));

  // Hit is set exactly for the matched reasons, and sub_id is zero without it
  a_result_hit_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_verdict_result_valid_s9
      |-> rmw_verdict_result_s9.hit == (rmw_verdict_result_s9.reason <= REASON_NDSCOM)
      && (rmw_verdict_result_s9.hit || rmw_verdict_result_s9.sub_id == '0));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_verdict_result_valid_s9 |-> !$isunknown(
      rmw_verdict_result_s9
  ));

  // Supervision updates write the deadline and pair their records
  a_update_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_sup_update_valid_s7
      |-> rmw_sup_update_s7.write_deadline
      && (!rmw_sup_update_s7.record_alarm || rmw_sup_update_s7.record_clear)
      && !$isunknown(
      rmw_sup_update_s7
  ));

  a_disarm_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_sup_update_valid_s7 && !rmw_sup_update_s7.deadline_word.armed
      |-> rmw_sup_update_s7.flag_clear
      && !rmw_sup_update_s7.record_alarm && !rmw_sup_update_s7.record_clear);

  a_update_has_token :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_sup_update_valid_s7 |-> $past(
      token_valid_s6 && state_write_s6
  ));

  // A refresh follows the flag lookup of its own subscription
  a_refresh_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_sup_update_valid_s7 && rmw_sup_update_s7.deadline_word.armed
      |-> $past(
      rmw_sup_lookup_valid_s4, LOOKUP_DELAY
  ) && $past(
      rmw_sup_lookup_sub_id_s4, LOOKUP_DELAY
  ) == rmw_sup_update_s7.sub_id);

  a_host_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_regs_result_valid |-> !$isunknown(
      rmw_regs_result
  ));

endmodule

bind dmp_state_rmw dmp_state_rmw_checker #(
    .SUBSCRIPTIONS(SUBSCRIPTIONS)
) u_state_rmw_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .init_units_active          (init_units_active),
    .init_active_q              (init_active_q),
    .init_address_q             (init_address_q),
    .table_rmw_token_s3         (table_rmw_token_s3),
    .token_valid_s6             (token_valid_s6),
    .frame_valid_s6             (frame_valid_s6),
    .host_valid_s6              (host_valid_s6),
    .state_address_s6           (state_address_s6),
    .state_view_s6              (state_view_s6),
    .state_write_s6             (state_write_s6),
    .state_next_s6              (state_next_s6),
    .state_address_s4           (state_address_s4),
    .state_write_s7             (state_write_s7),
    .state_address_s7           (state_address_s7),
    .state_next_s7              (state_next_s7),
    .state_array_s4             (u_state_ram.memory_array[state_address_s4]),
    .rmw_sup_lookup_valid_s4    (rmw_sup_lookup_valid_s4),
    .rmw_sup_lookup_sub_id_s4   (rmw_sup_lookup_sub_id_s4),
    .rmw_sup_update_valid_s7    (rmw_sup_update_valid_s7),
    .rmw_sup_update_s7          (rmw_sup_update_s7),
    .rmw_verdict_result_valid_s9(rmw_verdict_result_valid_s9),
    .rmw_verdict_result_s9      (rmw_verdict_result_s9),
    .rmw_regs_result_valid      (rmw_regs_result_valid),
    .rmw_regs_result            (rmw_regs_result)
);
