// Supervision checker

module dmp_supervision_checker
  import dmp_pkg::*;
#(
    parameter int unsigned SUBSCRIPTIONS   = NUM_SUBS,
    parameter int unsigned DEADLINE_ADDR_W = 10
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    init_sup_ready,
    input logic            [            TOD_W-1:0] tod_ns,
    input logic                                    sup_rmw_flag_s6,
    input logic                                    rmw_sup_update_valid_s7,
    input dmp_sup_update_t                         rmw_sup_update_s7,
    input logic            [RECORDS_PER_CYCLE-1:0] sup_queue_valid,
    input dmp_record_t     [RECORDS_PER_CYCLE-1:0] sup_queue_record,
    input logic            [    SUBSCRIPTIONS-1:0] alarm_flag_q,
    input logic                                    lookup_valid_s5,
    input logic            [            SUB_W-1:0] lookup_sub_id_s5,
    input logic                                    write_valid_s8,
    input logic            [            SUB_W-1:0] write_sub_id_s8,
    input logic            [            SUB_W-1:0] sweep_index_q,
    input logic            [            SUB_W-1:0] sweep_index_sw2,
    input logic                                    sweep_forward_sw2,
    input logic                                    sweep_confirm_sw4,
    input logic            [            SUB_W-1:0] sweep_index_sw4,
    input logic                                    deadline_write_enable,
    input logic            [  DEADLINE_ADDR_W-1:0] deadline_write_address
);

  // The token at S5 in cycle s reads its flag in s + 1. The flops hold that
  // flag in s + 3, once the sweeper decision of s and the tokens before s
  // have acted, and while no token at S5 in s - 3 to s - 1 wrote the entry.
  localparam int unsigned FLAG_SETTLE = 3;

  // A record leaves on sup_queue_valid three cycles after the cycle that raised it
  localparam int unsigned RECORD_DELAY = 3;

  logic                   ready_q;
  logic [      SUB_W-1:0] sweep_previous_q;
  logic [      SUB_W-1:0] sweep_next_index;
  logic                   sweep_steps;
  logic [            1:0] collision_q;
  logic [      SUB_W-1:0] collision_index_q  [          2];
  logic                   collision_decided;
  logic [FLAG_SETTLE-1:0] lookup_valid_q;
  logic [      SUB_W-1:0] lookup_sub_q       [FLAG_SETTLE];
  logic [FLAG_SETTLE-1:0] lookup_written_q;
  logic [FLAG_SETTLE-2:0] flag_seen_q;
  logic                   flag_settled;
  logic                   records_share_time;
  logic                   records_in_place;
  logic                   frame_alarm_paired;

  // Follow each flag lookup until its flag settles in the flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q   <= '0;
      lookup_written_q <= '0;
      flag_seen_q      <= '0;
      for (int stage = 0; stage < FLAG_SETTLE; stage++) lookup_sub_q[stage] <= '0;
    end else begin
      lookup_valid_q[0] <= lookup_valid_s5;
      lookup_sub_q[0] <= lookup_sub_id_s5;
      lookup_written_q[0] <= write_valid_s8 && (write_sub_id_s8 == lookup_sub_id_s5);
      flag_seen_q[0] <= sup_rmw_flag_s6;
      for (int stage = 1; stage < FLAG_SETTLE; stage++) begin
        lookup_valid_q[stage] <= lookup_valid_q[stage-1];
        lookup_sub_q[stage] <= lookup_sub_q[stage-1];
        lookup_written_q[stage] <= lookup_written_q[stage-1]
            || (write_valid_s8 && (write_sub_id_s8 == lookup_sub_q[stage-1]));
      end
      flag_seen_q[FLAG_SETTLE-2] <= flag_seen_q[0];
    end
  end

  assign flag_settled = !lookup_valid_q[FLAG_SETTLE-1] || lookup_written_q[FLAG_SETTLE-1]
      || (flag_seen_q[FLAG_SETTLE-2] == alarm_flag_q[lookup_sub_q[FLAG_SETTLE-1]]);

  // Track reads that met a write of the same word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      sweep_previous_q <= '0;
      collision_q <= '0;
      collision_index_q[0] <= '0;
      collision_index_q[1] <= '0;
    end else begin
      ready_q <= init_sup_ready;
      sweep_previous_q <= sweep_index_q;
      collision_q[0] <= init_sup_ready && deadline_write_enable
          && (deadline_write_address == DEADLINE_ADDR_W'(sweep_index_q));
      collision_q[1] <= collision_q[0];
      collision_index_q[0] <= sweep_index_q;
      collision_index_q[1] <= collision_index_q[0];
    end
  end

  assign sweep_next_index = (sweep_previous_q == SUB_W'(SUBSCRIPTIONS - 1)) ? '0
      : sweep_previous_q + 1'b1;
  assign sweep_steps = ready_q ? (sweep_index_q == sweep_next_index) : (sweep_index_q == '0);
  assign collision_decided = !collision_q[1] || (collision_index_q[1] != sweep_index_sw2)
      || sweep_forward_sw2;
  assign records_share_time = (!sup_queue_valid[0] || !sup_queue_valid[1]
      || sup_queue_record[0].timestamp == sup_queue_record[1].timestamp)
      && (!sup_queue_valid[1] || !sup_queue_valid[2]
      || sup_queue_record[1].timestamp == sup_queue_record[2].timestamp)
      && (!sup_queue_valid[0] || !sup_queue_valid[2]
      || sup_queue_record[0].timestamp == sup_queue_record[2].timestamp);
  assign records_in_place = (!sup_queue_valid[RECORD_SWEEPER_ALARM]
      || (sup_queue_record[RECORD_SWEEPER_ALARM].record_type == RECORD_ALARM
      && sup_queue_record[RECORD_SWEEPER_ALARM].source == SOURCE_SWEEPER))
      && (!sup_queue_valid[RECORD_TOKEN_ALARM]
      || (sup_queue_record[RECORD_TOKEN_ALARM].record_type == RECORD_ALARM
      && sup_queue_record[RECORD_TOKEN_ALARM].source == SOURCE_FRAME))
      && (!sup_queue_valid[RECORD_TOKEN_CLEAR]
      || (sup_queue_record[RECORD_TOKEN_CLEAR].record_type == RECORD_CLEAR
      && sup_queue_record[RECORD_TOKEN_CLEAR].source == SOURCE_FRAME));
  assign frame_alarm_paired = !rmw_sup_update_valid_s7 || !rmw_sup_update_s7.record_alarm
      || (rmw_sup_update_s7.record_clear && !rmw_sup_update_s7.flag_clear);

`ifdef FORMAL

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!sweep_confirm_sw4 || !alarm_flag_q[sweep_index_sw4]);
      assert (flag_settled);
      assert (sweep_steps);
      assert (collision_decided);
      assert (records_share_time);
      assert (records_in_place);
      assume (frame_alarm_paired);
    end
  end

`else

  // Hold the checks until the first reset, because flops start random in simulation
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end


  no_alarm_while_flag_set :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sweep_confirm_sw4 |-> !alarm_flag_q[sweep_index_sw4]);

  flag_seen_settles :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flag_settled);

  sweeper_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sweep_steps);

  corrupted_read_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) collision_decided);

  records_of_a_cycle_share_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) records_share_time);

  records_in_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) records_in_place);

  frame_alarm_with_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frame_alarm_paired);

  // Check that queue timestamps never fall while the time of day does not
  logic [       TOD_W-1:0] last_record_time;
  logic [       TOD_W-1:0] last_tod;
  logic [RECORD_DELAY-1:0] step_back_q;
  logic                    time_stepped_back;

  // Follow steps on the time line of the raising cycles, so that a step between a record's
  // raise and its exit still excuses the next lower timestamp
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_record_time  <= '0;
      last_tod          <= '0;
      step_back_q       <= '0;
      time_stepped_back <= 1'b1;
    end else if (reset_seen) begin
      last_tod <= tod_ns;
      step_back_q <= {step_back_q[RECORD_DELAY-2:0], tod_ns < last_tod};
      if (sup_queue_valid != '0) begin
        for (int position = 0; position < RECORDS_PER_CYCLE; position++) begin
          if (sup_queue_valid[position]) begin
            timestamps_never_decrease :
            assert (time_stepped_back || step_back_q[RECORD_DELAY-1]
                || sup_queue_record[position].timestamp >= last_record_time)
            else
              $error(
                  "record timestamp %0d is below the previous %0d",
                  sup_queue_record[position].timestamp,
                  last_record_time
              );
            last_record_time <= sup_queue_record[position].timestamp;
          end
        end
        time_stepped_back <= 1'b0;
      end else if (step_back_q[RECORD_DELAY-1]) begin
        time_stepped_back <= 1'b1;
      end
    end
  end

`endif

endmodule

bind dmp_supervision dmp_supervision_checker #(
    .SUBSCRIPTIONS  (SUBSCRIPTIONS),
    .DEADLINE_ADDR_W(DEADLINE_ADDR_W)
) u_supervision_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_sup_ready         (init_sup_ready),
    .tod_ns                 (tod_ns),
    .sup_rmw_flag_s6        (sup_rmw_flag_s6),
    .rmw_sup_update_valid_s7(rmw_sup_update_valid_s7),
    .rmw_sup_update_s7      (rmw_sup_update_s7),
    .sup_queue_valid        (sup_queue_valid),
    .sup_queue_record       (sup_queue_record),
    .alarm_flag_q           (alarm_flag_q),
    .lookup_valid_s5        (lookup_valid_s5),
    .lookup_sub_id_s5       (lookup_sub_id_s5),
    .write_valid_s8         (write_s8.valid),
    .write_sub_id_s8        (write_s8.sub_id),
    .sweep_index_q          (sweep_index_q),
    .sweep_index_sw2        (sweep_index_sw2),
    .sweep_forward_sw2      (sweep_forward_sw2),
    .sweep_confirm_sw4      (sweep_confirm_sw4),
    .sweep_index_sw4        (sweep_index_sw4),
    .deadline_write_enable  (deadline_write_enable),
    .deadline_write_address (deadline_write_address)
);
