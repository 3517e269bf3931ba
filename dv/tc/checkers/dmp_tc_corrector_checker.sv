// Transmit corrector checker

module dmp_tc_corrector_checker
  import dmp_tc_pkg::*;
#(
    parameter int unsigned LINE_BEATS = DELAY_LINE_BEATS
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             in_tvalid,
    input logic                             in_tready,
    input logic                [DATA_W-1:0] in_tdata,
    input logic                [KEEP_W-1:0] in_tkeep,
    input logic                             in_tlast,
    input logic                             in_start,
    input logic                             in_synced_q,
    input logic                             beat_keep,
    input logic                             beat_enable,
    input logic                             drop_last,
    input logic                             out_tvalid,
    input logic                             out_tready,
    input logic                [DATA_W-1:0] out_tdata,
    input logic                [KEEP_W-1:0] out_tkeep,
    input logic                             out_tlast,
    input logic                             out_tuser,
    input logic                             line_corrector_first_taken,
    input logic                             line_corrector_last_taken,
    input logic                             corrector_line_correct_q,
    input logic                             record_pending_q,
    input logic                             corrector_queue_valid,
    input dmp_tc_port_events_t              corrector_regs_events
);

  localparam int unsigned SHADOW_DEPTH = LINE_BEATS + 1;
  localparam int unsigned INDEX_W = $clog2(SHADOW_DEPTH);
  localparam int unsigned COUNT_W = $clog2(SHADOW_DEPTH + 1);

  // The correction stage reads the first-beat context in cycles a + 1 to a + CONTEXT_READS,
  // the last read being the residence limit, one step after the offset sum
  localparam int unsigned CONTEXT_READS = TX_OFFSET_DELAY + 4;
  localparam int unsigned READS_W = $clog2(CONTEXT_READS + 1);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              enable;
  } shadow_t;

  // Shadow of the beats held, in the order they were kept
  shadow_t [SHADOW_DEPTH-1:0] shadow_q;
  logic    [     INDEX_W-1:0] shadow_write_q;
  logic    [     INDEX_W-1:0] shadow_read_q;
  logic    [     COUNT_W-1:0] held_q;
  logic                       abort_pending_q;
  logic                       first_cycle_q;
  logic                       out_real_take;
  shadow_t                    shadow_head;
  logic    [             2:0] outcome_count;

  // First-beat context of the frame in the correction stage
  logic                       context_write;
  logic    [     COUNT_W-1:0] starts_waiting_q;
  logic    [     READS_W-1:0] reads_left_q;
  logic                       context_overwritten_q;
  logic                       result_used;

  assign out_real_take = out_tvalid && out_tready && !abort_pending_q;
  assign shadow_head   = shadow_q[shadow_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write_q  <= '0;
      shadow_read_q   <= '0;
      held_q          <= '0;
      abort_pending_q <= 1'b1;
      first_cycle_q   <= 1'b1;
    end else begin
      first_cycle_q <= 1'b0;
      if (out_tvalid && out_tready && abort_pending_q) begin
        abort_pending_q <= 1'b0;
      end
      if (beat_keep) begin
        shadow_q[shadow_write_q] <= '{
            data: in_tdata,
            keep: in_tkeep,
            last: in_tlast,
            enable: beat_enable
        };
        shadow_write_q <= shadow_write_q == INDEX_W'(SHADOW_DEPTH - 1) ? '0 : shadow_write_q + 1'b1;
      end
      if (out_real_take) begin
        shadow_read_q <= shadow_read_q == INDEX_W'(SHADOW_DEPTH - 1) ? '0 : shadow_read_q + 1'b1;
      end
      held_q <= held_q + COUNT_W'(beat_keep) - COUNT_W'(out_real_take);
    end
  end

  // Follow the context from its capture to the last read
  assign context_write = beat_keep && in_start;
  assign result_used = line_corrector_last_taken && (corrector_line_correct_q || record_pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_waiting_q      <= '0;
      reads_left_q          <= '0;
      context_overwritten_q <= 1'b0;
    end else begin
      starts_waiting_q <= starts_waiting_q + COUNT_W'(context_write) -
          COUNT_W'(line_corrector_first_taken);
      if (line_corrector_first_taken) begin
        reads_left_q          <= READS_W'(CONTEXT_READS);
        context_overwritten_q <= starts_waiting_q > COUNT_W'(1) || context_write;
      end else begin
        if (reads_left_q != '0) reads_left_q <= reads_left_q - 1'b1;
        if (context_write && reads_left_q > READS_W'(1)) context_overwritten_q <= 1'b1;
      end
    end
  end

  assign outcome_count = 3'(corrector_regs_events.corrected) +
      3'(corrector_regs_events.unchanged) + 3'(corrector_regs_events.saturated);

  // Occupancy and room
  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= COUNT_W'(LINE_BEATS));

  ready_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_tready |-> held_q < COUNT_W'(LINE_BEATS));

  // Order and framing kept, octets of disabled frames unchanged
  no_beat_invented :
  assert property (@(posedge clk) disable iff (!rst_n) out_real_take |-> held_q != '0);

  order_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_real_take |-> out_tkeep == shadow_head.keep && out_tlast == shadow_head.last);

  disabled_frame_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_real_take && !shadow_head.enable |-> out_tdata == shadow_head.data);

  user_only_at_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !abort_pending_q && !out_tlast |-> !out_tuser);

  // Null abort beat after reset
  abort_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_cycle_q |-> out_tvalid && out_tkeep == '0 && out_tlast && out_tuser);

  abort_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_pending_q |-> out_tvalid && out_tkeep == '0 && out_tlast && out_tuser);

  // Discard until the first start bit
  discard_before_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tvalid && in_tready && !in_synced_q && !in_start |-> !beat_keep);

  keep_from_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tvalid && in_tready && (in_synced_q || in_start) |-> beat_keep);

  // One outcome per frame, the cycle after its tlast leaves
  one_outcome_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_corrector_last_taken |=> outcome_count == 3'd1);

  outcome_only_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      !line_corrector_last_taken |=> outcome_count == '0 && !corrector_regs_events.damaged);

  damaged_matches_tuser :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_corrector_last_taken |=> corrector_regs_events.damaged == $past(
      out_tuser
  ));

  reset_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_last |=> corrector_regs_events.reset_drop);

  reset_drop_only_for_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      !drop_last |=> !corrector_regs_events.reset_drop);

  // A correction or record that is used was computed from its own frame's context. Nothing
  // else protects it, because the context has no copy per frame.
  context_kept_until_last_read :
  assert property (@(posedge clk) disable iff (!rst_n) result_used |-> !context_overwritten_q);

  context_reads_done_before_use :
  assert property (@(posedge clk) disable iff (!rst_n) result_used |-> reads_left_q == '0);

  first_taken_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_corrector_first_taken |-> starts_waiting_q != '0);

  record_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) corrector_queue_valid |-> $past(
      line_corrector_last_taken
  ));

endmodule

bind dmp_tc_corrector dmp_tc_corrector_checker #(
    .LINE_BEATS(LINE_BEATS)
) u_corrector_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .in_tvalid                 (in_tvalid),
    .in_tready                 (in_tready),
    .in_tdata                  (in_tdata),
    .in_tkeep                  (in_tkeep),
    .in_tlast                  (in_tlast),
    .in_start                  (in_sideband.start),
    .in_synced_q               (in_synced_q),
    .beat_keep                 (beat_keep),
    .beat_enable               (beat_enable),
    .drop_last                 (drop_last),
    .out_tvalid                (out_tvalid),
    .out_tready                (out_tready),
    .out_tdata                 (out_tdata),
    .out_tkeep                 (out_tkeep),
    .out_tlast                 (out_tlast),
    .out_tuser                 (out_tuser),
    .line_corrector_first_taken(line_corrector_first_taken),
    .line_corrector_last_taken (line_corrector_last_taken),
    .corrector_line_correct_q  (corrector_line_correct_q),
    .record_pending_q          (record_pending_q),
    .corrector_queue_valid     (corrector_queue_valid),
    .corrector_regs_events     (corrector_regs_events)
);
