// HSR slot scheduler checker

module dmp_hsr_scheduler_checker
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
    input logic                              sched_regs_read_taken,
    input dmp_hsr_token_t                    sched_table_token_s0,
    input logic               [NUM_RING-1:0] head_pending_q,
    input logic               [NUM_RING-1:0] head_issue,
    input logic               [NUM_TAPS-1:0] end_pending_q,
    input logic               [NUM_TAPS-1:0] end_issue
);

  localparam int unsigned NUM_LANES = 5;
  localparam int unsigned MAX_WAIT = SLOT_PERIOD - 1;
  localparam int unsigned MAINT_POSITION = 2 * int'(KIND_MAINT);

  // Reference slot position, lanes numbered by token kind
  logic              [   SLOT_W-1:0]             position_q;
  logic              [   SLOT_W-1:0]             next_position;
  logic              [NUM_LANES-1:0]             lane_capture;
  dmp_hsr_end_desc_t [NUM_LANES-1:0]             lane_desc;
  logic              [NUM_LANES-1:0]             lane_due;

  // Reference pending descriptors
  logic              [NUM_LANES-1:0]             expect_pending_q;
  logic              [NUM_LANES-1:0][WAIT_W-1:0] expect_wait_q;
  dmp_hsr_end_desc_t [NUM_LANES-1:0]             expect_desc_q;
  logic              [ NUM_RING-1:0]             expect_ended_q;
  logic              [ NUM_RING-1:0]             head_overtaken;

  // Reference pairing: each head descriptor of a port takes the next number, and an end
  // descriptor with head_sent names the last head of its port, which is its own
  int unsigned                                   head_count_q      [NUM_RING];
  int unsigned                                   expect_head_id_q  [NUM_RING];
  logic              [ NUM_RING-1:0]             expect_own_head_q;
  int unsigned                                   expect_own_id_q   [NUM_RING];

  // Reference token of the current cycle
  logic              [NUM_LANES-1:0]             due_q;
  logic              [   WAIT_W-1:0]             due_wait_q;
  dmp_hsr_end_desc_t                             due_desc_q;
  logic                                          due_head_done_q;
  logic                                          due_frame_ended_q;
  logic                                          due_maint_q;
  logic                                          maint_read_q;
  logic                                          taken_q;
  logic              [ BUCKET_W-1:0]             taken_bucket_q;

  logic                                          token_frame;
  logic                                          token_matches;

  // Count slot positions from the cycle ready rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (!table_units_ready) begin
      position_q <= '0;
    end else begin
      position_q <= (32'(position_q) == SLOT_PERIOD - 1) ? '0 : position_q + 1'b1;
    end
  end

  assign next_position = (32'(position_q) == SLOT_PERIOD - 1) ? '0 : position_q + 1'b1;

  // Map the parser outputs to lanes
  always_comb begin
    lane_capture = '0;
    lane_desc    = '0;
    for (int port = 0; port < NUM_RING; port++) begin
      lane_capture[port]           = parser_sched_head_valid_p2[port];
      lane_desc[port].sa           = parser_sched_head_p2[port].sa;
      lane_desc[port].seq          = parser_sched_head_p2[port].seq;
      lane_desc[port].bucket       = parser_sched_head_p2[port].bucket;
      lane_desc[port].path         = parser_sched_head_p2[port].path;
      lane_desc[port].da_class     = parser_sched_head_p2[port].da_class;
      lane_desc[port].hsr_tagged   = 1'b1;
      lane_desc[port].frame_config = parser_sched_head_p2[port].frame_config;
      lane_desc[port].frame_parity = parser_sched_head_p2[port].frame_parity;
    end
    for (int port = 0; port < NUM_TAPS; port++) begin
      lane_capture[int'(KIND_A_END)+port] = parser_sched_end_valid_p2[port];
      lane_desc[int'(KIND_A_END)+port]    = parser_sched_end_p2[port];
    end
  end

  // Find the lane whose slot is the next cycle
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_due[lane] = table_units_ready && expect_pending_q[lane]
          && (32'(next_position) == 2 * lane);
    end
    for (int port = 0; port < NUM_RING; port++) begin
      head_overtaken[port] = lane_due[int'(KIND_A_END)+port] && expect_pending_q[port]
          && expect_own_head_q[port] && (expect_head_id_q[port] == expect_own_id_q[port]);
    end
  end

  // Number the heads and name the own head of each end descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q      <= '{default: 0};
      expect_head_id_q  <= '{default: 0};
      expect_own_head_q <= '0;
      expect_own_id_q   <= '{default: 0};
    end else begin
      for (int port = 0; port < NUM_RING; port++) begin
        if (lane_capture[port]) begin
          head_count_q[port]     <= head_count_q[port] + 1;
          expect_head_id_q[port] <= head_count_q[port] + 1;
        end
        if (lane_capture[int'(KIND_A_END)+port]) begin
          expect_own_head_q[port] <= parser_sched_end_p2[port].head_sent;
          expect_own_id_q[port]   <= head_count_q[port] + (lane_capture[port] ? 1 : 0);
        end
      end
    end
  end

  // Follow each descriptor from capture to its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_pending_q <= '0;
      expect_wait_q    <= '0;
      expect_ended_q   <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_capture[lane]) begin
          expect_pending_q[lane] <= 1'b1;
          expect_wait_q[lane]    <= '0;
        end else if (lane_due[lane]) begin
          expect_pending_q[lane] <= 1'b0;
        end else if (expect_pending_q[lane]) begin
          expect_wait_q[lane] <= expect_wait_q[lane] + 1'b1;
        end
      end
      for (int port = 0; port < NUM_RING; port++) begin
        if (lane_capture[port]) begin
          expect_ended_q[port] <= 1'b0;
        end else if (head_overtaken[port]) begin
          expect_ended_q[port] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_capture[lane]) begin
        expect_desc_q[lane] <= lane_desc[lane];
      end
    end
  end

  // Expected token, one cycle after the lane is due
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q             <= '0;
      due_wait_q        <= '0;
      due_desc_q        <= '0;
      due_head_done_q   <= 1'b0;
      due_frame_ended_q <= 1'b0;
      due_maint_q       <= 1'b0;
      taken_q           <= 1'b0;
      taken_bucket_q    <= '0;
      maint_read_q      <= 1'b0;
    end else begin
      due_q             <= lane_due;
      due_wait_q        <= '0;
      due_desc_q        <= '0;
      due_head_done_q   <= 1'b0;
      due_frame_ended_q <= 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_due[lane]) begin
          due_wait_q <= expect_wait_q[lane];
          due_desc_q <= expect_desc_q[lane];
          if (lane >= int'(KIND_A_END)) begin
            due_head_done_q <= expect_desc_q[lane].head_sent;
          end
          if (lane < NUM_RING) begin
            due_frame_ended_q <= expect_ended_q[lane];
          end
        end
      end
      for (int port = 0; port < NUM_RING; port++) begin
        if (head_overtaken[port]) begin
          due_head_done_q <= 1'b0;
        end
      end
      due_maint_q    <= table_units_ready && (32'(next_position) == MAINT_POSITION);
      taken_q        <= sched_regs_read_taken;
      taken_bucket_q <= regs_sched_read_bucket;
      if (table_units_ready && (32'(next_position) == MAINT_POSITION)) begin
        maint_read_q <= sched_regs_read_taken;
      end
    end
  end

  // Compare the token with the reference
  always_comb begin
    token_frame = sched_table_token_s0.valid && (sched_table_token_s0.kind != KIND_MAINT);
    token_matches = (32'(sched_table_token_s0.kind) < NUM_LANES)
        && due_q[sched_table_token_s0.kind]
        && (sched_table_token_s0.slot_wait == due_wait_q)
        && (sched_table_token_s0.desc == due_desc_q)
        && (sched_table_token_s0.head_done == due_head_done_q)
        && (sched_table_token_s0.frame_ended == due_frame_ended_q)
        && !sched_table_token_s0.host_read;
  end

  // Descriptors come only after ready
  a_no_descriptor_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !table_units_ready |-> !(|parser_sched_head_valid_p2) && !(|parser_sched_end_valid_p2));

  // No descriptor overwrites a pending one
  for (genvar port = 0; port < NUM_RING; port++) begin : g_head
    a_head_not_overwritten :
    assert property (@(posedge clk) disable iff (!rst_n)
        parser_sched_head_valid_p2[port] |-> !head_pending_q[port] || head_issue[port]);
  end

  for (genvar port = 0; port < NUM_TAPS; port++) begin : g_end
    a_end_not_overwritten :
    assert property (@(posedge clk) disable iff (!rst_n)
        parser_sched_end_valid_p2[port] |-> !end_pending_q[port] || end_issue[port]);
  end

  // Slot order and one token per even cycle
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_table_token_s0.valid |-> 32'(position_q) == 2 * 32'(sched_table_token_s0.kind));

  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_table_token_s0.valid |-> 32'(sched_table_token_s0.kind) <= int'(KIND_MAINT));

  a_wait_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_table_token_s0.valid |-> 32'(sched_table_token_s0.slot_wait) <= MAX_WAIT);

  // Every descriptor leaves in its first slot, unchanged, with its wait
  a_token_expected :
  assert property (@(posedge clk) disable iff (!rst_n) token_frame |-> token_matches);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_due_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        due_q[lane] |-> sched_table_token_s0.valid
            && (32'(sched_table_token_s0.kind) == lane));

    a_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        expect_pending_q[lane] |-> 32'(expect_wait_q[lane]) <= MAX_WAIT);
  end

  // One maintenance token per period, carrying the host read when taken
  a_maint_every_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_maint_q |-> sched_table_token_s0.valid && (sched_table_token_s0.kind == KIND_MAINT));

  a_maint_only_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_table_token_s0.valid && (sched_table_token_s0.kind == KIND_MAINT) |-> due_maint_q);

  a_taken_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_regs_read_taken |-> regs_sched_read_valid);

  // A read takes its maintenance slot unless the slot before carried a read
  a_taken_in_maint :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sched_read_valid && table_units_ready && (32'(next_position) == MAINT_POSITION)
      && !maint_read_q |-> sched_regs_read_taken);

  a_sweep_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) sched_regs_read_taken |-> !maint_read_q);

  a_host_read_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_table_token_s0.valid && (sched_table_token_s0.kind == KIND_MAINT)
      |-> (sched_table_token_s0.host_read == taken_q)
          && (!taken_q || (sched_table_token_s0.host_bucket == taken_bucket_q)));

  // Cover points of the slots
  logic        maint_next;
  logic        read_deferred;
  int unsigned wait_class;
  logic        head_replaced;
  logic        end_replaced;

  assign maint_next = table_units_ready && (32'(next_position) == MAINT_POSITION);
  assign read_deferred = maint_next && regs_sched_read_valid && maint_read_q;
  assign head_replaced = |(parser_sched_head_valid_p2[NUM_RING-1:0] & head_issue);
  assign end_replaced = |(parser_sched_end_valid_p2 & end_issue);

  // Sort the slot wait into none, the longest and the rest
  always_comb begin
    wait_class = 1;
    if (sched_table_token_s0.slot_wait == '0) wait_class = 0;
    else if (32'(sched_table_token_s0.slot_wait) == MAX_WAIT) wait_class = 2;
  end

  covergroup hsr_scheduler_cg @(posedge clk);
    option.per_instance = 1;
    kind_cp: coverpoint sched_table_token_s0.kind iff (rst_n && token_frame) {
      bins a_head = {KIND_A_HEAD};
      bins b_head = {KIND_B_HEAD};
      bins a_end = {KIND_A_END};
      bins b_end = {KIND_B_END};
      bins i_end = {KIND_I_END};
    }
    wait_cp: coverpoint wait_class iff (rst_n && token_frame) {
      bins none = {0}; bins some = {1}; bins longest = {2};
    }
    wait_by_kind: cross kind_cp, wait_cp;
    overtaken_cp: coverpoint head_overtaken iff (rst_n && (|head_overtaken)) {
      bins a = {2'b01}; bins b = {2'b10};
    }
    host_read_cp: coverpoint {
      sched_regs_read_taken, read_deferred
    } iff (rst_n && maint_next) {
      bins taken = {2'b10}; bins deferred_to_sweep = {2'b01};
    }
    replaced_cp: coverpoint {
      head_replaced, end_replaced
    } iff (rst_n) {
      bins head = {2'b10, 2'b11}; bins end_kind = {2'b01, 2'b11};
    }
    all_pending_cp: coverpoint &expect_pending_q iff (rst_n) {bins five_pending = {1'b1};}
  endgroup

  hsr_scheduler_cg scheduler_coverage = new();

endmodule

bind dmp_hsr_scheduler dmp_hsr_scheduler_checker u_scheduler_checker (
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
    .sched_table_token_s0      (sched_table_token_s0),
    .head_pending_q            (head_pending_q),
    .head_issue                (head_issue),
    .end_pending_q             (end_pending_q),
    .end_issue                 (end_issue)
);
