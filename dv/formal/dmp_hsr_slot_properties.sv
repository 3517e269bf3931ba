// HSR slot determinism properties

module dmp_hsr_slot_properties
  import dmp_hsr_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              table_units_ready,
    input logic               [NUM_TAPS-1:0] parser_sched_head_valid_p2,
    input dmp_hsr_head_desc_t [NUM_TAPS-1:0] parser_sched_head_p2,
    input logic               [NUM_TAPS-1:0] parser_sched_end_valid_p2,
    input dmp_hsr_end_desc_t  [NUM_TAPS-1:0] parser_sched_end_p2,
    input logic                              regs_sched_read_valid,
    input logic               [BUCKET_W-1:0] regs_sched_read_bucket,
    input logic               [NUM_TAPS-1:0] parser_units_overrun,
    input logic                              regs_verdict_count_clear,
    input dmp_hsr_events_t                   table_events
);

  localparam int unsigned NUM_LANES = 5;
  localparam int unsigned MAX_WAIT = SLOT_PERIOD - 1;
  localparam int unsigned AGE_W = 5;
  localparam int unsigned AGE_LIMIT = 31;
  localparam int unsigned TABLE_STAGES = 3;

  // Ages counted from the descriptor cycle, t + 2
  localparam int unsigned ISSUE_AGE_MIN = 2;
  localparam int unsigned ISSUE_AGE_MAX = ISSUE_AGE_MIN + MAX_WAIT;
  localparam int unsigned HEAD_AGE = HEAD_LATENCY - PARSE_CYCLES;
  localparam int unsigned END_AGE = END_LATENCY - PARSE_CYCLES;

  // Design under proof
  logic                                                       sched_regs_read_taken;
  dmp_hsr_token_t                                             sched_table_token_s0;
  dmp_hsr_result_t                                            table_verdict_result_s3;
  logic            [    NUM_RING-1:0]                         verdict_head_valid;
  logic            [    NUM_RING-1:0]                         verdict_head_forward;
  dmp_hsr_reason_e [    NUM_RING-1:0]                         verdict_head_reason;
  logic            [    NUM_TAPS-1:0]                         verdict_end_valid;
  dmp_hsr_dest_t   [    NUM_TAPS-1:0]                         verdict_end_dest;
  dmp_hsr_edit_e   [    NUM_TAPS-1:0]                         verdict_end_edit;
  dmp_hsr_reason_e [    NUM_TAPS-1:0]                         verdict_end_reason;
  logic            [    NUM_TAPS-1:0][  SEQ_W-1:0]            verdict_end_seq;
  logic            [    NUM_TAPS-1:0][ LSDU_W-1:0]            verdict_end_lsdu_size;
  logic            [NUM_COUNTERS-1:0][COUNT_W-1:0]            verdict_regs_counters;
  logic                                                       verdict_regs_live_evict;

  // Table stand-in, a token turns into a result three cycles later
  dmp_hsr_token_t  [TABLE_STAGES-1:0]                         table_pipe_q;

  // Reference state, synchronous so that it stays independent of the design
  logic                                                       started_q = 1'b0;
  logic                                                       ready_q;
  logic                                                       read_valid_q;
  logic                                                       read_taken_q;
  logic            [    BUCKET_W-1:0]                         read_bucket_q;
  logic                                                       maint_read_q;
  logic            [             5:0]                         read_wait_q;
  logic            [      SLOT_W-1:0]                         position_q;
  logic            [   NUM_LANES-1:0]                         lane_valid;
  logic            [   NUM_LANES-1:0][  SEQ_W-1:0]            lane_seq;
  logic            [   NUM_LANES-1:0][  AGE_W-1:0]            spacing_q;
  logic            [   NUM_LANES-1:0][        1:0]            arrival_valid_q;
  logic            [   NUM_LANES-1:0][        1:0]            arrival_issued_q;
  logic            [   NUM_LANES-1:0][        1:0][AGE_W-1:0] arrival_age_q;
  logic            [   NUM_LANES-1:0][        1:0][SEQ_W-1:0] arrival_seq_q;

  logic                                                       active;
  logic            [   NUM_LANES-1:0]                         design_pending;
  logic            [   NUM_LANES-1:0][ WAIT_W-1:0]            design_wait;
  logic            [   NUM_LANES-1:0]                         expect_pending;
  logic            [   NUM_LANES-1:0][ WAIT_W-1:0]            expect_wait;
  logic            [   NUM_LANES-1:0]                         token_lane;
  logic            [   NUM_LANES-1:0][        1:0]            token_hit;
  logic            [   NUM_LANES-1:0]                         verdict_lane;
  logic            [   NUM_LANES-1:0][  SEQ_W-1:0]            verdict_seq;
  logic            [   NUM_LANES-1:0]                         verdict_due;
  logic            [   NUM_LANES-1:0]                         verdict_seq_ok;

  dmp_hsr_scheduler u_scheduler (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .table_units_ready         (table_units_ready),
      .parser_sched_head_valid_p2(parser_sched_head_valid_p2),
      .parser_sched_head_p2      (parser_sched_head_p2),
      .parser_sched_end_valid_p2 (parser_sched_end_valid_p2),
      .parser_sched_end_p2       (parser_sched_end_p2),
      .regs_sched_read_valid     (regs_sched_read_valid),
      .regs_sched_read_bucket    (regs_sched_read_bucket),
      .sched_regs_read_taken     (sched_regs_read_taken),
      .sched_table_token_s0      (sched_table_token_s0)
  );

  dmp_hsr_verdict u_verdict (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .table_verdict_result_s3 (table_verdict_result_s3),
      .parser_units_overrun    (parser_units_overrun),
      .regs_verdict_count_clear(regs_verdict_count_clear),
      .verdict_head_valid      (verdict_head_valid),
      .verdict_head_forward    (verdict_head_forward),
      .verdict_head_reason     (verdict_head_reason),
      .verdict_end_valid       (verdict_end_valid),
      .verdict_end_dest        (verdict_end_dest),
      .verdict_end_edit        (verdict_end_edit),
      .verdict_end_reason      (verdict_end_reason),
      .verdict_end_seq         (verdict_end_seq),
      .verdict_end_lsdu_size   (verdict_end_lsdu_size),
      .verdict_regs_counters   (verdict_regs_counters),
      .verdict_regs_live_evict (verdict_regs_live_evict)
  );

  // Delay each token by the table pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_pipe_q <= '0;
    end else begin
      table_pipe_q <= {table_pipe_q[TABLE_STAGES-2:0], sched_table_token_s0};
    end
  end

  // Carry the SeqNr to every verdict field that can hold it
  always_comb begin
    table_verdict_result_s3 = '0;
    table_verdict_result_s3.valid = table_pipe_q[TABLE_STAGES-1].valid;
    table_verdict_result_s3.kind = table_pipe_q[TABLE_STAGES-1].kind;
    table_verdict_result_s3.slot_wait = table_pipe_q[TABLE_STAGES-1].slot_wait;
    table_verdict_result_s3.forward = table_pipe_q[TABLE_STAGES-1].desc.seq[0];
    table_verdict_result_s3.reason = dmp_hsr_reason_e'(table_pipe_q[TABLE_STAGES-1].desc.seq[4:1]);
    table_verdict_result_s3.seq = table_pipe_q[TABLE_STAGES-1].desc.seq;
    table_verdict_result_s3.events = table_events;
  end

  // Track the environment
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      read_valid_q <= 1'b0;
      read_taken_q <= 1'b0;
    end else begin
      ready_q      <= table_units_ready;
      read_valid_q <= regs_sched_read_valid;
      read_taken_q <= sched_regs_read_taken;
    end
    read_bucket_q <= regs_sched_read_bucket;
  end

  // Track the last maintenance token and how long a read has waited
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_read_q <= 1'b0;
      read_wait_q  <= '0;
    end else begin
      if (sched_table_token_s0.valid && (sched_table_token_s0.kind == KIND_MAINT)) begin
        maint_read_q <= sched_table_token_s0.host_read;
      end
      if (!regs_sched_read_valid || sched_regs_read_taken) begin
        read_wait_q <= '0;
      end else if (read_wait_q != '1) begin
        read_wait_q <= read_wait_q + 1'b1;
      end
    end
  end

  // Count slot positions from the cycle ready rises
  always_ff @(posedge clk) begin
    if (!rst_n || !table_units_ready) begin
      position_q <= '0;
    end else begin
      position_q <= (32'(position_q) == SLOT_PERIOD - 1) ? '0 : position_q + 1'b1;
    end
  end

  // Lanes in token kind order
  always_comb begin
    for (int port = 0; port < NUM_RING; port++) begin
      lane_valid[port] = parser_sched_head_valid_p2[port];
      lane_seq[port]   = parser_sched_head_p2[port].seq;
    end
    for (int port = 0; port < NUM_TAPS; port++) begin
      lane_valid[NUM_RING+port] = parser_sched_end_valid_p2[port];
      lane_seq[NUM_RING+port]   = parser_sched_end_p2[port].seq;
    end
  end

  // Match the token and the verdicts against the arrivals
  always_comb begin
    active = started_q && rst_n;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      token_lane[lane] = sched_table_token_s0.valid && (32'(sched_table_token_s0.kind) == lane);
      for (int entry = 0; entry < 2; entry++) begin
        token_hit[lane][entry] = token_lane[lane] && arrival_valid_q[lane][entry]
            && !arrival_issued_q[lane][entry]
            && (32'(arrival_age_q[lane][entry]) == 32'(sched_table_token_s0.slot_wait) + 2)
            && (arrival_seq_q[lane][entry] == sched_table_token_s0.desc.seq);
      end
    end
    for (int port = 0; port < NUM_RING; port++) begin
      verdict_lane[port] = verdict_head_valid[port];
      verdict_seq[port]  = {11'b0, verdict_head_reason[port], verdict_head_forward[port]};
    end
    for (int port = 0; port < NUM_TAPS; port++) begin
      verdict_lane[NUM_RING+port] = verdict_end_valid[port];
      verdict_seq[NUM_RING+port]  = verdict_end_seq[port];
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      verdict_due[lane]    = 1'b0;
      verdict_seq_ok[lane] = 1'b0;
      for (int entry = 0; entry < 2; entry++) begin
        if (arrival_valid_q[lane][entry] && (32'(arrival_age_q[lane][entry])
            == ((lane < NUM_RING) ? HEAD_AGE : END_AGE))) begin
          verdict_due[lane] = 1'b1;
          verdict_seq_ok[lane] = (lane < NUM_RING)
              ? (verdict_seq[lane][4:0] == arrival_seq_q[lane][entry][4:0])
              : (verdict_seq[lane] == arrival_seq_q[lane][entry]);
        end
      end
    end
  end

  // Keep the last two arrivals of each lane with their ages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing_q        <= '1;
      arrival_valid_q  <= '0;
      arrival_issued_q <= '0;
      arrival_age_q    <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int entry = 0; entry < 2; entry++) begin
          if (token_hit[lane][entry]) begin
            arrival_issued_q[lane][entry] <= 1'b1;
          end
          if (32'(arrival_age_q[lane][entry]) < AGE_LIMIT) begin
            arrival_age_q[lane][entry] <= arrival_age_q[lane][entry] + 1'b1;
          end
        end
        if (32'(spacing_q[lane]) < AGE_LIMIT) begin
          spacing_q[lane] <= spacing_q[lane] + 1'b1;
        end
        if (lane_valid[lane]) begin
          spacing_q[lane] <= AGE_W'(1);
          arrival_valid_q[lane] <= {arrival_valid_q[lane][0], 1'b1};
          arrival_issued_q[lane] <= {arrival_issued_q[lane][0] || token_hit[lane][0], 1'b0};
          arrival_age_q[lane][1]    <= (32'(arrival_age_q[lane][0]) < AGE_LIMIT)
              ? arrival_age_q[lane][0] + 1'b1 : arrival_age_q[lane][0];
          arrival_age_q[lane][0] <= AGE_W'(1);
          arrival_seq_q[lane][1] <= arrival_seq_q[lane][0];
          arrival_seq_q[lane][0] <= lane_seq[lane];
        end
      end
    end
  end

  // Environment: reset first, ready rises once, the tap rule, reads held until taken
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!table_units_ready);
    end
    if (rst_n && ready_q) begin
      assume (table_units_ready);
    end
    if (!table_units_ready) begin
      assume (lane_valid == '0);
      assume (!regs_sched_read_valid);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_valid[lane]) begin
        assume (32'(spacing_q[lane]) >= TAP_MIN_SPACING);
      end
    end
    if (rst_n && read_valid_q && !read_taken_q) begin
      assume (regs_sched_read_valid);
      assume (regs_sched_read_bucket == read_bucket_q);
    end
  end

  // Tokens keep the slot order, and every descriptor leaves w cycles late in its slot
  always_comb begin
    if (active) begin
      if (sched_table_token_s0.valid) begin
        assert (32'(position_q) == 2 * 32'(sched_table_token_s0.kind));
        assert (32'(sched_table_token_s0.slot_wait) <= MAX_WAIT);
      end
      if (table_units_ready && ready_q && (32'(position_q) == 2 * int'(KIND_MAINT))) begin
        assert (sched_table_token_s0.valid && (sched_table_token_s0.kind == KIND_MAINT));
        assert (sched_table_token_s0.host_read == read_taken_q);
        assert (!(sched_table_token_s0.host_read && maint_read_q));
      end
      assert (32'(read_wait_q) < 2 * SLOT_PERIOD);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (token_lane[lane]) begin
          assert (token_hit[lane] != '0);
        end
        for (int entry = 0; entry < 2; entry++) begin
          if (arrival_valid_q[lane][entry]
              && (32'(arrival_age_q[lane][entry]) > ISSUE_AGE_MAX)) begin
            assert (arrival_issued_q[lane][entry]);
          end
        end
      end
    end
  end

  // Every verdict comes exactly L cycles after its beat, and only then
  always_comb begin
    if (active) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        assert (verdict_lane[lane] == verdict_due[lane]);
        if (verdict_due[lane]) begin
          assert (verdict_seq_ok[lane]);
        end
      end
    end
  end

  // Tie the reference to the design state
  always_comb begin
    for (int port = 0; port < NUM_RING; port++) begin
      design_pending[port] = u_scheduler.head_pending_q[port];
      design_wait[port]    = u_scheduler.head_wait_q[port];
    end
    for (int port = 0; port < NUM_TAPS; port++) begin
      design_pending[NUM_RING+port] = u_scheduler.end_pending_q[port];
      design_wait[NUM_RING+port]    = u_scheduler.end_wait_q[port];
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      expect_pending[lane] = 1'b0;
      expect_wait[lane]    = '0;
      for (int entry = 0; entry < 2; entry++) begin
        if (arrival_valid_q[lane][entry] && !arrival_issued_q[lane][entry]
            && !token_hit[lane][entry]) begin
          expect_pending[lane] = 1'b1;
          expect_wait[lane]    = WAIT_W'(arrival_age_q[lane][entry] - 1'b1);
        end
      end
    end
  end

  always_comb begin
    if (active) begin
      assert (u_scheduler.slot_q == position_q);
      assert (32'(position_q) < SLOT_PERIOD);
      if (sched_table_token_s0.valid && (sched_table_token_s0.kind == KIND_MAINT)) begin
        assert (u_scheduler.maint_read_q == sched_table_token_s0.host_read);
      end else begin
        assert (u_scheduler.maint_read_q == maint_read_q);
      end
      assert (design_pending == expect_pending);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (expect_pending[lane]) begin
          assert (design_wait[lane] == expect_wait[lane]);
        end
      end
      if (!ready_q) begin
        assert (!sched_table_token_s0.valid);
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int entry = 0; entry < 2; entry++) begin
          if (arrival_valid_q[lane][entry] && (32'(arrival_age_q[lane][entry]) < ISSUE_AGE_MIN)) begin
            assert (!arrival_issued_q[lane][entry]);
          end
        end
      end
    end
  end

  // Reach the longest waits and a full load
  always_comb begin
    if (active) begin
      cover (sched_table_token_s0.valid && (32'(sched_table_token_s0.slot_wait) == MAX_WAIT));
      cover (verdict_end_valid[PORT_I] && verdict_head_valid[PORT_A]);
      cover (&verdict_due);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{verdict_end_dest, verdict_end_edit, verdict_end_reason,
                            verdict_end_lsdu_size, verdict_regs_counters,
                            verdict_regs_live_evict, lane_seq};

endmodule
