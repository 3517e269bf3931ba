// Capture drain port checker

module dmp_tc_capture_port_checker
  import dmp_tc_pkg::*;
#(
    parameter int unsigned DEPTH = CAPTURE_DEPTH
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic           [NUM_SOURCES-1:0] source_queue_valid,
    input dmp_tc_record_t [NUM_SOURCES-1:0] source_queue_record,
    input logic                             regs_queue_pop,
    input logic                             queue_regs_head_valid,
    input dmp_tc_record_t                   queue_regs_head,
    input logic           [    LEVEL_W-1:0] queue_regs_level,
    input logic                             queue_regs_drop
);

  // Cycles a record may take from entry to the head and the level
  localparam int unsigned SETTLE_CYCLES = 4;

  dmp_tc_record_t                   shadow_q         [              $];
  dmp_tc_record_t                   pending_q        [    NUM_SOURCES];
  logic           [NUM_SOURCES-1:0] pending_valid_q;
  logic           [   SOURCE_W-1:0] visit_q;
  longint                           drops_expected_q;
  longint                           drops_seen_q;
  longint                           drops_history_q  [SETTLE_CYCLES+1];
  int                               level_history_q  [SETTLE_CYCLES+1];
  int                               pops_history_q   [SETTLE_CYCLES+1];
  int                               quiet_q;
  bit                               popped_q;
  dmp_tc_record_t                   popped_record_q;
  longint                           cycle_q;

  bit                               head_wrong_q;
  bit                               head_invented_q;
  bit                               drops_extra_q;
  bit                               drops_missing_q;
  bit                               level_wrong_q;
  bit                               head_missing_q;
  string                            detail_q;

  always @(posedge clk) begin
    int             source;
    int             pops_since;
    dmp_tc_record_t record;

    head_wrong_q    <= 1'b0;
    head_invented_q <= 1'b0;
    drops_extra_q   <= 1'b0;
    drops_missing_q <= 1'b0;
    level_wrong_q   <= 1'b0;
    head_missing_q  <= 1'b0;

    if (!rst_n) begin
      shadow_q.delete();
      pending_valid_q  = '0;
      visit_q          = '0;
      drops_expected_q = 0;
      drops_seen_q     = 0;
      drops_history_q  = '{default: 0};
      level_history_q  = '{default: 0};
      pops_history_q   = '{default: 0};
      quiet_q          = 0;
      popped_q         = 1'b0;
      cycle_q          = 0;
    end else begin

      // Check the head against the oldest record and take a pop, allowing one cycle for the
      // head to move on after a pop
      if (popped_q && queue_regs_head_valid && queue_regs_head == popped_record_q) begin
      end else if (queue_regs_head_valid && shadow_q.size() == 0) begin
        head_invented_q <= 1'b1;
        detail_q <= $sformatf(
            "cycle %0d: head %h with no record in the queue", cycle_q, queue_regs_head
        );
      end else if (queue_regs_head_valid && queue_regs_head != shadow_q[0]) begin
        head_wrong_q <= 1'b1;
        detail_q <= $sformatf(
            "cycle %0d: head %h, oldest record %h", cycle_q, queue_regs_head, shadow_q[0]
        );
      end
      if (!queue_regs_head_valid && shadow_q.size() != 0 && quiet_q >= SETTLE_CYCLES) begin
        head_missing_q <= 1'b1;
        detail_q <= $sformatf("cycle %0d: no head with %0d records held", cycle_q, shadow_q.size());
      end
      pops_since = 0;
      popped_q   = 1'b0;
      if (regs_queue_pop && queue_regs_head_valid && shadow_q.size() != 0) begin
        popped_record_q = shadow_q.pop_front();
        popped_q        = 1'b1;
        pops_since      = 1;
      end

      // Check the level against the records held
      for (int age = 0; age < SETTLE_CYCLES; age++) pops_since += pops_history_q[age];
      if (int'(queue_regs_level) > shadow_q.size() + pops_since
          || int'(queue_regs_level) < level_history_q[SETTLE_CYCLES-1] - pops_since) begin
        level_wrong_q <= 1'b1;
        detail_q <= $sformatf(
            "cycle %0d: level %0d with %0d records held", cycle_q, queue_regs_level, shadow_q.size()
        );
      end

      // Take new offers, a second one from a busy source being dropped
      for (source = 0; source < NUM_SOURCES; source++) begin
        if (!source_queue_valid[source]) continue;
        if (pending_valid_q[source]) begin
          drops_expected_q++;
        end else begin
          pending_valid_q[source] = 1'b1;
          pending_q[source]       = source_queue_record[source];
        end
      end

      // Let the visited source enter or meet a full queue. A pop in the same cycle frees its
      // entry only at the clock edge, so it still counts as held here.
      quiet_q++;
      if (pending_valid_q[visit_q]) begin
        record = pending_q[visit_q];
        pending_valid_q[visit_q] = 1'b0;
        if (shadow_q.size() + int'(popped_q) >= DEPTH) begin
          drops_expected_q++;
        end else begin
          shadow_q.push_back(record);
          quiet_q = 0;
        end
      end
      if (regs_queue_pop) quiet_q = 0;
      visit_q = visit_q + 1'b1;

      // Compare the drops counted with a short lag
      if (queue_regs_drop) drops_seen_q++;
      if (drops_seen_q > drops_expected_q) begin
        drops_extra_q <= 1'b1;
        detail_q <= $sformatf(
            "cycle %0d: %0d drops counted, %0d expected", cycle_q, drops_seen_q, drops_expected_q
        );
      end
      if (drops_seen_q < drops_history_q[SETTLE_CYCLES-1]) begin
        drops_missing_q <= 1'b1;
        detail_q <= $sformatf(
            "cycle %0d: %0d drops counted, %0d expected",
            cycle_q,
            drops_seen_q,
            drops_history_q[SETTLE_CYCLES-1]
        );
      end

      // Age the history
      for (int age = SETTLE_CYCLES; age > 0; age--) begin
        drops_history_q[age] = drops_history_q[age-1];
        level_history_q[age] = level_history_q[age-1];
        pops_history_q[age]  = pops_history_q[age-1];
      end
      drops_history_q[0] = drops_expected_q;
      level_history_q[0] = shadow_q.size();
      pops_history_q[0]  = regs_queue_pop && queue_regs_head_valid ? 1 : 0;
      cycle_q++;
    end
  end

  // Hold the reset checks until the first reset edge, because flops start random in simulation
  bit reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end


  head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !head_wrong_q)
  else $error("%s", detail_q);

  head_from_a_record :
  assert property (@(posedge clk) disable iff (!rst_n) !head_invented_q)
  else $error("%s", detail_q);

  head_shown :
  assert property (@(posedge clk) disable iff (!rst_n) !head_missing_q)
  else $error("%s", detail_q);

  no_uncounted_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !drops_missing_q)
  else $error("%s", detail_q);

  no_drop_without_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !drops_extra_q)
  else $error("%s", detail_q);

  level_counts_records :
  assert property (@(posedge clk) disable iff (!rst_n) !level_wrong_q)
  else $error("%s", detail_q);

  level_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_regs_level) <= DEPTH)
  else $error("level %0d above the depth", queue_regs_level);

  queue_empty_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !queue_regs_head_valid && queue_regs_level == '0)
  else $error("queue not empty in reset");

endmodule

bind dmp_tc_capture_queue dmp_tc_capture_port_checker u_port_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .source_queue_valid   (source_queue_valid),
    .source_queue_record  (source_queue_record),
    .regs_queue_pop       (regs_queue_pop),
    .queue_regs_head_valid(queue_regs_head_valid),
    .queue_regs_head      (queue_regs_head),
    .queue_regs_level     (queue_regs_level),
    .queue_regs_drop      (queue_regs_drop)
);
