// Receive stamper checker

module dmp_tc_rx_stamp_checker
  import dmp_tc_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic           clk,
    input logic           rst_n,
    input logic           rx_tvalid,
    input logic           rx_tlast,
    input logic           stamp_valid,
    input dmp_tc_stamp_t  stamp,
    input logic           stamp_queue_valid,
    input dmp_tc_record_t stamp_queue_record,
    input logic           armed_q,
    input logic           frame_start,
    input logic           frame_armed_q,
    input logic           frame_enable_q,
    input logic           frame_error_q,
    input logic           end_valid_p1
);

  localparam int unsigned IDLE_W = $clog2(ARM_IDLE_CYCLES + 1);

  logic [STAMP_LATENCY:1] tlast_history_q;
  logic [     IDLE_W-1:0] idle_run_q;
  logic                   last_beat_was_tlast_q;

  // Delay every tlast by the stamp latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_history_q <= '0;
    end else begin
      tlast_history_q <= {tlast_history_q[STAMP_LATENCY-1:1], rx_tvalid && rx_tlast};
    end
  end

  // Track the idle run and the last beat for the arming rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q            <= '0;
      last_beat_was_tlast_q <= 1'b0;
    end else if (rx_tvalid) begin
      idle_run_q            <= '0;
      last_beat_was_tlast_q <= rx_tlast;
    end else if (idle_run_q != IDLE_W'(ARM_IDLE_CYCLES)) begin
      idle_run_q <= idle_run_q + IDLE_W'(1);
    end
  end

  // One stamp for every tlast, exactly STAMP_LATENCY cycles later
  a_stamp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_valid == tlast_history_q[STAMP_LATENCY]);

  a_end_stage :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid_p1 == tlast_history_q[1]);

  // Zero fields outside a valid stamp
  a_stamp_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !stamp_valid |-> stamp == '0);

  a_invalid_stamp_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !stamp.valid |-> stamp == '0);

  a_class_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_valid |-> (stamp.msg_class == CLASS_OTHER) || (stamp.msg_class == CLASS_EVENT)
          || (stamp.msg_class == CLASS_GENERAL));

  a_other_type_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_valid && (stamp.msg_class == CLASS_OTHER) |-> stamp.message_type == '0);

  a_event_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_valid && (stamp.msg_class == CLASS_EVENT) |-> stamp.message_type < 4'd4);

  a_valid_from_arming :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_valid |-> stamp.valid == $past(
      frame_armed_q
  ));

  // Arming
  a_armed_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tvalid && rx_tlast |=> armed_q);

  a_disarmed_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tvalid && !rx_tlast |=> !armed_q);

  a_armed_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (idle_run_q == IDLE_W'(ARM_IDLE_CYCLES)) |-> armed_q);

  a_armed_for_a_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> (idle_run_q == IDLE_W'(ARM_IDLE_CYCLES)) || last_beat_was_tlast_q);

  a_armed_beat_starts :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tvalid && armed_q |-> frame_start);

  // A record goes with a valid event stamp of a good, enabled frame
  a_record_with_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_queue_valid |-> stamp_valid && stamp.valid && (stamp.msg_class == CLASS_EVENT));

  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_queue_valid |-> (stamp_queue_record.direction == DIRECTION_RX)
          && (stamp_queue_record.port == PORT_W'(PORT)) && (stamp_queue_record.host_tag == '0)
          && (stamp_queue_record.message_type == stamp.message_type)
          && (stamp_queue_record.wire_time[STAMP_TIME_W-1:0] == stamp.ingress_time));

  a_record_conditions :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_queue_valid |-> $past(
      frame_enable_q && !frame_error_q
  ));

endmodule

bind dmp_tc_rx_stamp dmp_tc_rx_stamp_checker #(
    .PORT(PORT)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rx_tvalid         (rx_tvalid),
    .rx_tlast          (rx_tlast),
    .stamp_valid       (stamp_valid),
    .stamp             (stamp),
    .stamp_queue_valid (stamp_queue_valid),
    .stamp_queue_record(stamp_queue_record),
    .armed_q           (armed_q),
    .frame_start       (frame_start),
    .frame_armed_q     (frame_armed_q),
    .frame_enable_q    (frame_enable_q),
    .frame_error_q     (frame_error_q),
    .end_valid_p1      (end_valid_p1)
);
