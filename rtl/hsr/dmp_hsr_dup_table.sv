// Duplicate table

module dmp_hsr_dup_table
  import dmp_hsr_pkg::*;
#(
    parameter int unsigned BUCKETS    = NUM_BUCKETS,
    parameter int unsigned STAMP_UNIT = STAMP_UNIT_CYCLES
) (
    input logic clk,
    input logic rst_n,

    input dmp_hsr_config_t regs_units_config,
    input dmp_hsr_token_t  sched_table_token_s0,

    // Flush and sequence counter
    input  logic             regs_table_flush_start,
    output logic             table_regs_flush_busy,
    input  logic             regs_table_seq_write_valid,
    input  logic [SEQ_W-1:0] regs_table_seq_write_value,
    output logic [SEQ_W-1:0] table_regs_seq_counter,

    // Host table read
    output logic            table_regs_read_valid,
    output dmp_hsr_bucket_t table_regs_read_data,

    output logic            table_units_ready,
    output dmp_hsr_result_t table_verdict_result_s3
);

  localparam int unsigned ADDRESS_W = $clog2(BUCKETS);

  // Token fields carried to the decision
  typedef struct packed {
    dmp_hsr_token_t       token;
    logic [TAG_W-1:0]     key_tag;
    logic [SEQ_W-1:0]     key_seq;
    logic [ADDRESS_W-1:0] address;
  } stage_t;

  // Control
  logic                                              clear_write;
  logic            [    ADDRESS_W-1:0]               clear_address;
  logic                                              flush_busy;
  logic                                              ready;
  logic            [        AGE_W-1:0]               stamp_now;
  logic            [        AGE_W-1:0]               stamp_next;
  logic            [    ADDRESS_W-1:0]               sweep_address;
  logic            [        SEQ_W-1:0]               seq_counter_q;
  logic                                              seq_write_pending_q;
  logic            [        SEQ_W-1:0]               seq_write_value_q;
  logic            [        AGE_W-1:0]               expiry_limit_next;
  logic            [        AGE_W-1:0]               expiry_limit_q;
  logic                                              expiry_wrap_q;

  // S0
  dmp_hsr_token_t                                    token_s0;
  stage_t                                            stage_s0;
  logic            [     BUCKET_W-1:0]               interlink_bucket_s0;
  logic            [     BUCKET_W-1:0]               bucket_s0;
  logic                                              table_read_s0;
  logic                                              sweep_step_s0;

  // S1
  logic                                              valid_s1;
  stage_t                                            stage_s1;
  logic                                              forward_s1;
  logic            [     NUM_WAYS-1:0]               forward_match_s1;
  logic            [     NUM_WAYS-1:0]               forward_free_s1;
  logic            [     NUM_WAYS-1:0]               forward_expired_s1;
  logic            [     NUM_WAYS-1:0][NUM_WAYS-1:0] forward_order_s1;

  // S2
  logic                                              valid_s2;
  stage_t                                            stage_s2;
  logic                                              forward_s2;
  logic            [     NUM_WAYS-1:0]               forward_match_s2;
  logic            [     NUM_WAYS-1:0]               forward_free_s2;
  logic            [     NUM_WAYS-1:0]               forward_expired_s2;
  logic            [     NUM_WAYS-1:0][NUM_WAYS-1:0] forward_order_s2;
  dmp_hsr_bucket_t                                   read_data_s2;
  logic            [     NUM_WAYS-1:0]               read_match_s2;
  logic            [     NUM_WAYS-1:0]               read_free_s2;
  logic            [     NUM_WAYS-1:0]               read_expired_s2;
  logic            [     NUM_WAYS-1:0][NUM_WAYS-1:0] read_order_s2;
  dmp_hsr_bucket_t                                   bucket_view_s2;
  logic            [     NUM_WAYS-1:0]               way_match_s2;
  logic            [     NUM_WAYS-1:0]               way_free_s2;
  logic            [     NUM_WAYS-1:0]               way_expired_s2;
  logic            [     NUM_WAYS-1:0][NUM_WAYS-1:0] way_order_s2;
  logic                                              table_open_s2;
  logic                                              port_b_s2;
  logic                                              head_decided_s2;
  logic                                              head_set_seen_s2;
  logic                                              head_set_sent_s2;
  dmp_hsr_bucket_t                                   bucket_next_s2;
  logic                                              bucket_write_s2;
  logic                                              host_read_s2;
  logic                                              seq_take_s2;
  logic                                              seq_load_s2;
  dmp_hsr_result_t                                   result_s2;
  logic                                              outcome_write_s2;
  logic                                              outcome_decided_s2;
  logic                                              outcome_set_seen_s2;
  logic                                              outcome_set_sent_s2;

  // S3 write-back
  logic                                              write_s3;
  logic            [    ADDRESS_W-1:0]               write_address_s3;
  dmp_hsr_bucket_t                                   write_bucket_s3;
  dmp_hsr_result_t                                   result_s3;
  logic                                              host_read_valid_s3;
  dmp_hsr_bucket_t                                   host_read_data_s3;

  // Table RAM port
  logic                                              ram_enable;
  logic                                              ram_write;
  logic            [    ADDRESS_W-1:0]               ram_address;
  logic            [BUCKET_DATA_W-1:0]               ram_write_data;
  logic            [BUCKET_DATA_W-1:0]               ram_read_data;

  // Order the stamps of a bucket, bit [way][other] set when way is at least as old. Live
  // entries are younger than FORGET_TIME, below 2^15 units, so the sign of the stamp
  // difference orders them without the current stamp, and the order runs beside the expiry
  // compare instead of after it.
  function automatic logic [NUM_WAYS-1:0][NUM_WAYS-1:0] stamp_order(input dmp_hsr_bucket_t bucket);
    logic [NUM_WAYS-1:0][NUM_WAYS-1:0] order;
    logic [AGE_W-1:0] difference;
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int other = 0; other < NUM_WAYS; other++) begin
        difference = bucket[other].age - bucket[way].age;
        order[way][other] = !difference[AGE_W-1];
      end
    end
    return order;
  endfunction

  // Initialization, flush, age and sweep
  dmp_hsr_table_control #(
      .BUCKETS   (BUCKETS),
      .STAMP_UNIT(STAMP_UNIT)
  ) u_control (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_table_flush_start(regs_table_flush_start),
      .sweep_step_s0         (sweep_step_s0),
      .clear_write           (clear_write),
      .clear_address         (clear_address),
      .flush_busy            (flush_busy),
      .ready                 (ready),
      .stamp_now             (stamp_now),
      .stamp_next            (stamp_next),
      .sweep_address         (sweep_address)
  );

  // Configuration that only the other units use
  logic unused_config;

  // S0: form the bucket and the key part that the entries hold
  assign token_s0 = sched_table_token_s0;
  assign interlink_bucket_s0 = token_s0.desc.sa_hash ^ dmp_hsr_tag_hash(
      {{MAC_W{1'b0}}, seq_counter_q[SEQ_W-1:BUCKET_W]}
  ) ^ seq_counter_q[BUCKET_W-1:0];

  always_comb begin
    stage_s0.token   = token_s0;
    stage_s0.key_seq = token_s0.desc.seq;
    bucket_s0        = token_s0.desc.bucket;
    if (token_s0.kind == KIND_I_END) begin
      stage_s0.key_seq = seq_counter_q;
      bucket_s0        = interlink_bucket_s0;
    end
    stage_s0.key_tag = {token_s0.desc.sa, stage_s0.key_seq[SEQ_W-1:BUCKET_W]};
    stage_s0.address = bucket_s0[ADDRESS_W-1:0];
    if (token_s0.kind == KIND_MAINT) begin
      stage_s0.address = token_s0.host_read ? token_s0.host_bucket[ADDRESS_W-1:0] : sweep_address;
    end
  end

  assign table_read_s0 = token_s0.valid && !clear_write;
  assign sweep_step_s0 = token_s0.valid && token_s0.kind == KIND_MAINT && !token_s0.host_read;

  // Serve initialization and flush first, then the write-back, then the token read. A
  // write-back that meets the flush is dropped, because the flush clears its bucket anyway.
  assign ram_enable = clear_write || write_s3 || table_read_s0;
  assign ram_write = clear_write || write_s3;
  assign ram_address = clear_write ? clear_address : write_s3 ? write_address_s3 : stage_s0.address;
  assign ram_write_data = clear_write ? '0 : write_bucket_s3;

  dmp_ram_1p #(
      .DEPTH(BUCKETS),
      .WIDTH(BUCKET_DATA_W)
  ) u_table_ram (
      .clk           (clk),
      .mem_enable    (ram_enable),
      .mem_write     (ram_write),
      .mem_address   (ram_address),
      .mem_write_data(ram_write_data),
      .mem_write_mask({BUCKET_DATA_W{1'b1}}),
      .mem_read_data (ram_read_data)
  );

  // S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= token_s0.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (token_s0.valid) stage_s1 <= stage_s0;
  end

  // Compare against the write-back of the token two slots ahead while the RAM is read
  assign forward_s1 = write_s3 && write_address_s3 == stage_s1.address;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      forward_match_s1[way] = write_bucket_s3[way].tag == stage_s1.key_tag;
      forward_free_s1[way] = write_bucket_s3[way].flags == '0;
      forward_expired_s1[way] = AGE_W'(stamp_next - write_bucket_s3[way].age)
          >= AGE_W'(regs_units_config.forget_time);
    end
  end

  assign forward_order_s1  = stamp_order(write_bucket_s3);

  // Bound the expired stamps of the next cycle. A stamp is expired when it lies on the
  // circular range from the current stamp + 1 to the limit, so S2 needs two compares of the
  // stamp against registers and no subtract.
  assign expiry_limit_next = stamp_next - AGE_W'(regs_units_config.forget_time);

  // S2, with the RAM output registered before any logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2       <= 1'b0;
      forward_s2     <= 1'b0;
      expiry_limit_q <= '0;
      expiry_wrap_q  <= 1'b0;
    end else begin
      valid_s2       <= valid_s1;
      forward_s2     <= valid_s1 && forward_s1;
      expiry_limit_q <= expiry_limit_next;
      expiry_wrap_q  <= stamp_next >= expiry_limit_next;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      stage_s2           <= stage_s1;
      read_data_s2       <= ram_read_data;
      forward_match_s2   <= forward_match_s1;
      forward_free_s2    <= forward_free_s1;
      forward_expired_s2 <= forward_expired_s1;
      forward_order_s2   <= forward_order_s1;
    end
  end

  // Compare the registered RAM data
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      read_match_s2[way] = read_data_s2[way].tag == stage_s2.key_tag;
      read_free_s2[way]  = read_data_s2[way].flags == '0;
      if (expiry_wrap_q) begin
        read_expired_s2[way] = read_data_s2[way].age > stamp_now
            || read_data_s2[way].age <= expiry_limit_q;
      end else begin
        read_expired_s2[way] = read_data_s2[way].age > stamp_now
            && read_data_s2[way].age <= expiry_limit_q;
      end
    end
  end

  assign read_order_s2  = stamp_order(read_data_s2);

  // Take the newer bucket
  assign bucket_view_s2 = forward_s2 ? write_bucket_s3 : read_data_s2;
  assign way_match_s2   = forward_s2 ? forward_match_s2 : read_match_s2;
  assign way_free_s2    = forward_s2 ? forward_free_s2 : read_free_s2;
  assign way_expired_s2 = forward_s2 ? forward_expired_s2 : read_expired_s2;
  assign way_order_s2   = forward_s2 ? forward_order_s2 : read_order_s2;
  assign table_open_s2  = !flush_busy;

  // Head outcome of the frame
  assign port_b_s2      = stage_s2.token.kind == KIND_B_HEAD || stage_s2.token.kind == KIND_B_END;

  dmp_hsr_head_outcome u_head_outcome (
      .clk           (clk),
      .rst_n         (rst_n),
      .outcome_write (outcome_write_s2),
      .write_port_b  (port_b_s2),
      .write_parity  (stage_s2.token.desc.frame_parity),
      .write_decided (outcome_decided_s2),
      .write_set_seen(outcome_set_seen_s2),
      .write_set_sent(outcome_set_sent_s2),
      .read_port_b   (port_b_s2),
      .read_parity   (stage_s2.token.desc.frame_parity),
      .read_decided  (head_decided_s2),
      .read_set_seen (head_set_seen_s2),
      .read_set_sent (head_set_sent_s2)
  );

  // Decide
  dmp_hsr_table_decide u_decide (
      .token_s2           (valid_s2 ? stage_s2.token : '0),
      .table_open_s2      (table_open_s2),
      .key_tag_s2         (stage_s2.key_tag),
      .key_seq_s2         (stage_s2.key_seq),
      .untagged_deliver   (regs_units_config.untagged_deliver),
      .stamp_now_s2       (stamp_now),
      .bucket_view_s2     (bucket_view_s2),
      .way_match_s2       (way_match_s2),
      .way_free_s2        (way_free_s2),
      .way_expired_s2     (way_expired_s2),
      .way_order_s2       (way_order_s2),
      .head_decided_s2    (head_decided_s2),
      .head_set_seen_s2   (head_set_seen_s2),
      .head_set_sent_s2   (head_set_sent_s2),
      .bucket_next_s2     (bucket_next_s2),
      .bucket_write_s2    (bucket_write_s2),
      .host_read_s2       (host_read_s2),
      .seq_take_s2        (seq_take_s2),
      .seq_load_s2        (seq_load_s2),
      .result_s2          (result_s2),
      .outcome_write_s2   (outcome_write_s2),
      .outcome_decided_s2 (outcome_decided_s2),
      .outcome_set_seen_s2(outcome_set_seen_s2),
      .outcome_set_sent_s2(outcome_set_sent_s2)
  );

  // S3: write-back register, result and host read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s3           <= 1'b0;
      result_s3          <= '0;
      host_read_valid_s3 <= 1'b0;
    end else begin
      write_s3           <= bucket_write_s2;
      result_s3          <= result_s2;
      host_read_valid_s3 <= host_read_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_write_s2) begin
      write_address_s3 <= stage_s2.address;
      write_bucket_s3  <= bucket_next_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (host_read_s2) host_read_data_s3 <= table_open_s2 ? bucket_view_s2 : '0;
  end

  // Sequence counter of frames from I
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_write_pending_q <= 1'b0;
      seq_write_value_q   <= '0;
    end else if (regs_table_seq_write_valid) begin
      seq_write_pending_q <= 1'b1;
      seq_write_value_q   <= regs_table_seq_write_value;
    end else if (seq_load_s2) begin
      seq_write_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_counter_q <= '0;
    end else if (seq_take_s2) begin
      seq_counter_q <= stage_s2.key_seq + 1'b1;
    end else if (seq_load_s2 && seq_write_pending_q) begin
      seq_counter_q <= seq_write_value_q;
    end
  end

  // Outputs
  assign table_regs_flush_busy = flush_busy;
  assign table_regs_seq_counter = seq_counter_q;
  assign table_regs_read_valid = host_read_valid_s3;
  assign table_regs_read_data = host_read_data_s3;
  assign table_units_ready = ready;
  assign table_verdict_result_s3 = result_s3;

  assign unused_config = ^{
      regs_units_config.enable,
      regs_units_config.mode,
      regs_units_config.cut_through,
      regs_units_config.fcs_present,
      regs_units_config.net_id
  };

endmodule
