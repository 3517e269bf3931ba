// HSR slot scheduler

module dmp_hsr_scheduler
  import dmp_hsr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              table_units_ready,
    input  logic               [NUM_TAPS-1:0] parser_sched_head_valid_p2,
    input  dmp_hsr_head_desc_t [NUM_TAPS-1:0] parser_sched_head_p2,
    input  logic               [NUM_TAPS-1:0] parser_sched_end_valid_p2,
    input  dmp_hsr_end_desc_t  [NUM_TAPS-1:0] parser_sched_end_p2,
    input  logic                              regs_sched_read_valid,
    input  logic               [BUCKET_W-1:0] regs_sched_read_bucket,
    output logic                              sched_regs_read_taken,
    output dmp_hsr_token_t                    sched_table_token_s0
);

  localparam int unsigned NUM_KINDS = 6;
  localparam int unsigned KIND_SPACING = 2;

  // Slot position within the period and next-slot decode
  logic               [   SLOT_W-1:0]             slot_q;
  logic               [NUM_KINDS-1:0]             issue_kind;
  dmp_hsr_kind_e                                  issue_kind_code;

  // Pending head descriptors of A and B
  logic               [ NUM_RING-1:0]             head_pending_q;
  logic               [ NUM_RING-1:0][WAIT_W-1:0] head_wait_q;
  logic               [ NUM_RING-1:0]             head_ended_q;
  dmp_hsr_head_desc_t [ NUM_RING-1:0]             head_desc_q;
  logic               [ NUM_RING-1:0]             head_capture;
  logic               [ NUM_RING-1:0]             head_issue;
  logic               [ NUM_RING-1:0]             head_overtaken;

  // Pending end descriptors of A, B and I
  logic               [ NUM_TAPS-1:0]             end_pending_q;
  logic               [ NUM_TAPS-1:0][WAIT_W-1:0] end_wait_q;
  dmp_hsr_end_desc_t  [ NUM_TAPS-1:0]             end_desc_q;
  logic               [ NUM_TAPS-1:0]             end_capture;
  logic               [ NUM_TAPS-1:0]             end_issue;
  logic               [ NUM_RING-1:0]             end_head_pending_q;

  // Token register
  logic                                           maint_issue;
  logic                                           maint_read_q;
  logic                                           token_load;
  dmp_hsr_token_t                                 token_d;
  dmp_hsr_token_t                                 token_q;

  logic                                           unused_inputs;

  // Count slot positions from the cycle ready rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (!table_units_ready) begin
      slot_q <= '0;
    end else if (32'(slot_q) == SLOT_PERIOD - 1) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // Decode the kind whose slot is the next cycle. The head slot of A in the
  // cycle ready rises is never loaded, which is safe because no descriptor
  // can be pending before ready.
  always_comb begin
    issue_kind      = '0;
    issue_kind_code = KIND_A_HEAD;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      issue_kind[kind] = table_units_ready
          && (32'(slot_q) == (KIND_SPACING * kind + SLOT_PERIOD - 1) % SLOT_PERIOD);
      if (issue_kind[kind]) begin
        issue_kind_code = dmp_hsr_kind_e'(kind);
      end
    end
  end

  // Route the head descriptors of the ring ports
  always_comb begin
    for (int port = 0; port < NUM_RING; port++) begin
      head_capture[port] = parser_sched_head_valid_p2[port];
      head_issue[port]   = head_pending_q[port] && issue_kind[int'(KIND_A_HEAD)+port];
    end
  end

  // Find a head still pending when the end of its own frame leaves
  always_comb begin
    for (int port = 0; port < NUM_RING; port++) begin
      head_overtaken[port] = end_issue[port] && end_head_pending_q[port];
    end
  end

  // Hold one head descriptor per ring port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_pending_q <= '0;
      head_wait_q    <= '0;
      head_ended_q   <= '0;
    end else begin
      for (int port = 0; port < NUM_RING; port++) begin
        if (head_capture[port]) begin
          head_pending_q[port] <= 1'b1;
          head_wait_q[port]    <= '0;
          head_ended_q[port]   <= 1'b0;
        end else if (head_issue[port]) begin
          head_pending_q[port] <= 1'b0;
          head_wait_q[port]    <= '0;
        end else if (head_pending_q[port]) begin
          head_wait_q[port] <= head_wait_q[port] + 1'b1;
          if (head_overtaken[port]) begin
            head_ended_q[port] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_desc_q <= '0;
    end else begin
      for (int port = 0; port < NUM_RING; port++) begin
        if (head_capture[port]) begin
          head_desc_q[port] <= parser_sched_head_p2[port];
        end
      end
    end
  end

  // Hold one end descriptor per port
  always_comb begin
    for (int port = 0; port < NUM_TAPS; port++) begin
      end_capture[port] = parser_sched_end_valid_p2[port];
      end_issue[port]   = end_pending_q[port] && issue_kind[int'(KIND_A_END)+port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_pending_q <= '0;
      end_wait_q    <= '0;
    end else begin
      for (int port = 0; port < NUM_TAPS; port++) begin
        if (end_capture[port]) begin
          end_pending_q[port] <= 1'b1;
          end_wait_q[port]    <= '0;
        end else if (end_issue[port]) begin
          end_pending_q[port] <= 1'b0;
          end_wait_q[port]    <= '0;
        end else if (end_pending_q[port]) begin
          end_wait_q[port] <= end_wait_q[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_desc_q <= '0;
    end else begin
      for (int port = 0; port < NUM_TAPS; port++) begin
        if (end_capture[port]) begin
          end_desc_q[port] <= parser_sched_end_p2[port];
        end
      end
    end
  end

  // Pair each pending end descriptor of A and B with the head descriptor of its own frame.
  // With head_sent that head was captured no later than the end, and no later head can come
  // before the end is captured, so the head pending after that edge is its own. The pairing
  // holds until that head leaves, whatever descriptors of the port were lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_head_pending_q <= '0;
    end else begin
      for (int port = 0; port < NUM_RING; port++) begin
        if (end_capture[port]) begin
          end_head_pending_q[port] <= parser_sched_end_p2[port].head_sent
              && (head_capture[port] || (head_pending_q[port] && !head_issue[port]));
        end else if (head_issue[port]) begin
          end_head_pending_q[port] <= 1'b0;
        end
      end
    end
  end

  // Take the host read in the maintenance slot. A read never takes two maintenance slots
  // running, so the sweeper visits every bucket within 2 x 1,024 periods and an expired
  // entry is freed long before its age can wrap.
  assign maint_issue = issue_kind[int'(KIND_MAINT)];
  assign sched_regs_read_taken = maint_issue && regs_sched_read_valid && !maint_read_q;

  // Remember whether the last maintenance slot carried a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_read_q <= 1'b0;
    end else if (maint_issue) begin
      maint_read_q <= sched_regs_read_taken;
    end
  end

  // Build the token of the next slot
  always_comb begin
    token_d      = '0;
    token_d.kind = issue_kind_code;
    for (int port = 0; port < NUM_RING; port++) begin
      if (head_issue[port]) begin
        token_d.slot_wait         = head_wait_q[port];
        token_d.frame_ended       = head_ended_q[port];
        token_d.desc.sa           = head_desc_q[port].sa;
        token_d.desc.seq          = head_desc_q[port].seq;
        token_d.desc.bucket       = head_desc_q[port].bucket;
        token_d.desc.path         = head_desc_q[port].path;
        token_d.desc.da_class     = head_desc_q[port].da_class;
        token_d.desc.hsr_tagged   = 1'b1;
        token_d.desc.frame_config = head_desc_q[port].frame_config;
        token_d.desc.frame_parity = head_desc_q[port].frame_parity;
      end
    end
    for (int port = 0; port < NUM_TAPS; port++) begin
      if (end_issue[port]) begin
        token_d.slot_wait = end_wait_q[port];
        token_d.desc      = end_desc_q[port];
        token_d.head_done = end_desc_q[port].head_sent;
      end
    end
    for (int port = 0; port < NUM_RING; port++) begin
      if (head_overtaken[port]) begin
        token_d.head_done = 1'b0;
      end
    end
    if (sched_regs_read_taken) begin
      token_d.host_read   = 1'b1;
      token_d.host_bucket = regs_sched_read_bucket;
    end
    token_d.valid = token_load;
  end

  assign token_load = (|head_issue) || (|end_issue) || maint_issue;

  // Register the token ahead of the SRAM address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
    end else if (token_load) begin
      token_q <= token_d;
    end else begin
      token_q.valid <= 1'b0;
    end
  end

  assign sched_table_token_s0 = token_q;

  // Port I makes no head descriptors
  assign unused_inputs = ^{parser_sched_head_valid_p2[PORT_I], parser_sched_head_p2[PORT_I]};

endmodule
