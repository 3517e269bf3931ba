// Match table checker

module dmp_match_table_checker
  import dmp_pkg::*;
#(
    parameter int unsigned BUCKETS = NUM_BUCKETS,
    parameter int unsigned STASH_ENTRIES = STASH_DEPTH
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_units_active,
    input dmp_token_t       sched_table_token_s0,
    input dmp_match_token_t table_rmw_token_s3
);

  localparam int unsigned PIPE_STAGES = 3;

  // Shadow table, updated atomically in S0 order
  dmp_entry_t                         shadow_way     [     NUM_WAYS] [BUCKETS][ENTRIES_PER_BUCKET];
  dmp_entry_t                         shadow_stash   [STASH_ENTRIES];

  dmp_token_t                         token;
  dmp_match_token_t                   expect_s0;
  logic             [PIPE_STAGES-1:0] expect_valid_q;
  dmp_match_token_t [PIPE_STAGES-1:0] expect_token_q;
  logic                               frame_goose;

  assign token = sched_table_token_s0;
  assign frame_goose = token.valid && !token.host && token.desc.goose_ok;

  // Look the token up in the shadow as if it were alone
  always_comb begin
    dmp_key_t key;
    logic [BUCKET_W-1:0] hash0;
    logic [BUCKET_W-1:0] hash1;
    logic [BUCKET_W-1:0] bucket0;
    logic [BUCKET_W-1:0] bucket1;
    dmp_table_result_t result;
    dmp_entry_t candidate;

    key     = token.host ? token.cmd.entry.key : token.desc.key;
    hash0   = token.host ? dmp_hash0(key) : token.desc.hash0;
    hash1   = token.host ? dmp_hash1(key) : token.desc.hash1;
    bucket0 = BUCKET_W'(32'(hash0) % BUCKETS);
    bucket1 = BUCKET_W'(32'(hash1) % BUCKETS);
    result  = '0;

    // Search in priority order
    for (int slot = 0; slot < ENTRIES_PER_BUCKET && !result.hit; slot++) begin
      candidate = shadow_way[0][bucket0][slot];
      if (candidate.valid && candidate.key == key) begin
        result.hit    = 1'b1;
        result.entry  = candidate;
        result.bucket = bucket0;
        result.slot   = slot[0];
      end
    end
    for (int slot = 0; slot < ENTRIES_PER_BUCKET && !result.hit; slot++) begin
      candidate = shadow_way[1][bucket1][slot];
      if (candidate.valid && candidate.key == key) begin
        result.hit    = 1'b1;
        result.entry  = candidate;
        result.way    = 1'b1;
        result.bucket = bucket1;
        result.slot   = slot[0];
      end
    end
    for (int index = 0; index < STASH_ENTRIES && !result.hit; index++) begin
      candidate = shadow_stash[index];
      if (candidate.valid && candidate.key == key) begin
        result.hit         = 1'b1;
        result.entry       = candidate;
        result.in_stash    = 1'b1;
        result.stash_index = STASH_W'(index);
      end
    end

    expect_s0       = '0;
    expect_s0.token = token;
    if (token.host) begin
      expect_s0.token.desc = '0;
    end else begin
      expect_s0.token.cmd = '0;
    end
    if (frame_goose) begin
      expect_s0.hit    = result.hit;
      expect_s0.sub_id = result.entry.sub_id;
    end else if (token.host) begin
      case (token.cmd.opcode)
        CMD_LOOKUP: begin
          expect_s0.table_result       = result;
          expect_s0.table_result.hash0 = hash0;
          expect_s0.table_result.hash1 = hash1;
        end
        CMD_ENTRY_READ: begin
          expect_s0.table_result.entry =
              shadow_way[token.cmd.way][32'(token.cmd.bucket)%BUCKETS][token.cmd.slot];
        end
        CMD_STASH_READ: begin
          if (32'(token.cmd.stash_index) < STASH_ENTRIES) begin
            expect_s0.table_result.entry = shadow_stash[token.cmd.stash_index];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Apply host writes at S0
  always_ff @(posedge clk) begin
    if (init_units_active) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        for (int bucket = 0; bucket < BUCKETS; bucket++) begin
          for (int slot = 0; slot < ENTRIES_PER_BUCKET; slot++) begin
            shadow_way[way][bucket][slot] <= '0;
          end
        end
      end
      for (int index = 0; index < STASH_ENTRIES; index++) begin
        shadow_stash[index] <= '0;
      end
    end else if (token.valid && token.host) begin
      if (token.cmd.opcode == CMD_ENTRY_WRITE) begin
        shadow_way[token.cmd.way][32'(token.cmd.bucket)%BUCKETS][token.cmd.slot] <= token.cmd.entry;
      end
      if ((token.cmd.opcode == CMD_STASH_WRITE) && (32'(token.cmd.stash_index) < STASH_ENTRIES)) begin
        shadow_stash[token.cmd.stash_index] <= token.cmd.entry;
      end
    end
  end

  // Delay the expectation to S3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[PIPE_STAGES-2:0], token.valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_token_q <= {expect_token_q[PIPE_STAGES-2:0], expect_s0};
  end

  // Hold the checks until the first reset, because flops start random in simulation
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // No token before the table is cleared
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) init_units_active |-> !token.valid);

  // Frame hashes agree with the key
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_goose |-> (token.desc.hash0 == dmp_hash0(
      token.desc.key
  )) && (token.desc.hash1 == dmp_hash1(
      token.desc.key
  )));

  // Every token leaves at S3 with the atomic outcome
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      table_rmw_token_s3.token.valid == expect_valid_q[PIPE_STAGES-1]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      table_rmw_token_s3.token.valid |-> table_rmw_token_s3 == expect_token_q[PIPE_STAGES-1]);

  // A miss carries no subscription
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      table_rmw_token_s3.token.valid && !table_rmw_token_s3.hit |-> table_rmw_token_s3.sub_id == '0);

endmodule

bind dmp_match_table dmp_match_table_checker #(
    .BUCKETS      (BUCKETS),
    .STASH_ENTRIES(STASH_ENTRIES)
) u_match_table_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_units_active   (init_units_active),
    .sched_table_token_s0(sched_table_token_s0),
    .table_rmw_token_s3  (table_rmw_token_s3)
);
