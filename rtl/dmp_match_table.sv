// Two-way hashed exact-match table

module dmp_match_table
  import dmp_pkg::*;
#(
    parameter int unsigned BUCKETS = NUM_BUCKETS,
    parameter int unsigned STASH_ENTRIES = STASH_DEPTH
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_units_active,
    input  logic             [SUB_W-1:0] init_units_index,
    input  dmp_token_t                   sched_table_token_s0,
    output dmp_match_token_t             table_rmw_token_s3
);

  localparam int unsigned ADDR_W = $clog2(BUCKETS);
  localparam int unsigned WAY_SLOTS = NUM_WAYS * ENTRIES_PER_BUCKET;

  typedef dmp_entry_t [ENTRIES_PER_BUCKET-1:0] bucket_t;

  // S0 decode
  dmp_token_t token_s0;
  dmp_token_t token_owned_s0;
  logic frame_lookup_s0;
  logic host_lookup_s0;
  logic lookup_s0;
  logic entry_write_s0;
  logic entry_read_s0;
  dmp_key_t lookup_key_s0;
  logic [BUCKET_W-1:0] cmd_hash0_s0;
  logic [BUCKET_W-1:0] cmd_hash1_s0;
  logic [BUCKET_W-1:0] hash0_s0;
  logic [BUCKET_W-1:0] hash1_s0;

  // Way SRAM ports
  logic init_clear;
  logic [NUM_WAYS-1:0] way_enable_s0;
  logic [NUM_WAYS-1:0] way_write_s0;
  logic [NUM_WAYS-1:0][ADDR_W-1:0] way_address_s0;
  bucket_t way_write_data_s0;
  bucket_t way_write_mask_s0;
  bucket_t [NUM_WAYS-1:0] way_read_data_s1;

  // S1 pipeline and stash
  logic valid_s1;
  dmp_token_t token_s1;
  logic lookup_s1;
  dmp_key_t lookup_key_s1;
  logic [BUCKET_W-1:0] hash0_s1;
  logic [BUCKET_W-1:0] hash1_s1;

  logic [STASH_ENTRIES-1:0] stash_valid_q;
  dmp_key_t [STASH_ENTRIES-1:0] stash_key_q;
  logic [STASH_ENTRIES-1:0][SUB_W-1:0] stash_sub_id_q;
  logic [STASH_ENTRIES-1:0] stash_select_s1;
  logic [STASH_ENTRIES-1:0] stash_write_s1;
  logic [STASH_ENTRIES-1:0] stash_match_s1;
  logic stash_hit_s1;
  logic [STASH_W-1:0] stash_index_s1;
  logic [SUB_W-1:0] stash_sub_id_s1;
  dmp_entry_t stash_read_entry_s1;

  // S2 pipeline, compare and select
  logic valid_s2;
  dmp_token_t token_s2;
  logic lookup_s2;
  dmp_key_t lookup_key_s2;
  logic [BUCKET_W-1:0] hash0_s2;
  logic [BUCKET_W-1:0] hash1_s2;
  bucket_t [NUM_WAYS-1:0] way_data_s2;
  logic stash_hit_s2;
  logic [STASH_W-1:0] stash_index_s2;
  logic [SUB_W-1:0] stash_sub_id_s2;
  dmp_entry_t stash_read_entry_s2;

  dmp_entry_t [WAY_SLOTS-1:0] way_entry_s2;
  logic [WAY_SLOTS-1:0] way_match_s2;
  logic [WAY_SLOTS-1:0] way_first_s2;
  logic way_hit_s2;
  logic match_hit_s2;
  dmp_entry_t match_entry_s2;
  logic match_way_s2;
  logic match_slot_s2;
  dmp_table_result_t table_result_s2;
  dmp_match_token_t match_token_s2;

  // S3 output
  logic valid_s3;
  dmp_match_token_t match_token_s3;

  assign token_s0 = sched_table_token_s0;

  // Classify the S0 token
  always_comb begin
    frame_lookup_s0 = token_s0.valid && !token_s0.host && token_s0.desc.goose_ok;
    host_lookup_s0  = token_s0.valid && token_s0.host && (token_s0.cmd.opcode == CMD_LOOKUP);
    lookup_s0       = frame_lookup_s0 || host_lookup_s0;
    entry_write_s0  = token_s0.valid && token_s0.host && (token_s0.cmd.opcode == CMD_ENTRY_WRITE);
    entry_read_s0   = token_s0.valid && token_s0.host && (token_s0.cmd.opcode == CMD_ENTRY_READ);
  end

  // Hash the command key
  dmp_table_hash #(
      .POLY(HASH0_POLY)
  ) u_cmd_hash0 (
      .key (token_s0.cmd.entry.key),
      .hash(cmd_hash0_s0)
  );

  dmp_table_hash #(
      .POLY(HASH1_POLY)
  ) u_cmd_hash1 (
      .key (token_s0.cmd.entry.key),
      .hash(cmd_hash1_s0)
  );

  // Select the key and the bucket indexes
  always_comb begin
    if (token_s0.host) begin
      lookup_key_s0 = token_s0.cmd.entry.key;
      hash0_s0      = cmd_hash0_s0;
      hash1_s0      = cmd_hash1_s0;
    end else begin
      lookup_key_s0 = token_s0.desc.key;
      hash0_s0      = token_s0.desc.hash0;
      hash1_s0      = token_s0.desc.hash1;
    end
  end

  // Clear each bucket once, the pass walks more indexes than there are buckets
  assign init_clear = init_units_active && (32'(init_units_index) < BUCKETS);

  // Drive the way SRAMs
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      logic entry_way;
      entry_way = (entry_write_s0 || entry_read_s0) && (token_s0.cmd.way == way[0]);
      way_enable_s0[way] = init_clear || lookup_s0 || entry_way;
      way_write_s0[way] = init_clear || (entry_write_s0 && (token_s0.cmd.way == way[0]));
      if (init_units_active) begin
        way_address_s0[way] = init_units_index[ADDR_W-1:0];
      end else if (entry_write_s0 || entry_read_s0) begin
        way_address_s0[way] = token_s0.cmd.bucket[ADDR_W-1:0];
      end else begin
        way_address_s0[way] = (way == 0) ? hash0_s0[ADDR_W-1:0] : hash1_s0[ADDR_W-1:0];
      end
    end
  end

  // Write one entry, or clear whole buckets during initialization
  always_comb begin
    if (init_units_active) begin
      way_write_data_s0 = '0;
      way_write_mask_s0 = '1;
    end else begin
      way_write_data_s0 = '0;
      way_write_mask_s0 = '0;
      for (int slot = 0; slot < ENTRIES_PER_BUCKET; slot++) begin
        way_write_data_s0[slot] = token_s0.cmd.entry;
        way_write_mask_s0[slot] = (token_s0.cmd.slot == slot[0]) ? '1 : '0;
      end
    end
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    dmp_ram_1p #(
        .DEPTH(BUCKETS),
        .WIDTH(BUCKET_DATA_W)
    ) u_way_ram (
        .clk           (clk),
        .mem_enable    (way_enable_s0[way]),
        .mem_write     (way_write_s0[way]),
        .mem_address   (way_address_s0[way]),
        .mem_write_data(way_write_data_s0),
        .mem_write_mask(way_write_mask_s0),
        .mem_read_data (way_read_data_s1[way])
    );
  end

  // Advance S0 to S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= token_s0.valid;
    end
  end

  // Clear the fields the token does not own, the scheduler passes them ungated
  always_comb begin
    token_owned_s0 = token_s0;
    if (token_s0.host) begin
      token_owned_s0.desc = '0;
    end else begin
      token_owned_s0.cmd = '0;
    end
  end

  // Capture S1 in every cycle, because an enable would hang this whole register on the slot
  // mux valid and its fanout tree.
  always_ff @(posedge clk) begin
    token_s1      <= token_owned_s0;
    lookup_s1     <= lookup_s0;
    lookup_key_s1 <= lookup_key_s0;
    hash0_s1      <= hash0_s0;
    hash1_s1      <= hash1_s0;
  end

  // Stash write at the end of S1, in S0 order with the lookups that compare it in S1
  always_comb begin
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      stash_select_s1[index] = token_s1.cmd.stash_index == STASH_W'(index);
      stash_write_s1[index] = valid_s1 && token_s1.host
          && (token_s1.cmd.opcode == CMD_STASH_WRITE) && stash_select_s1[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_valid_q <= '0;
    end else begin
      for (int index = 0; index < STASH_ENTRIES; index++) begin
        if (init_units_active) begin
          stash_valid_q[index] <= 1'b0;
        end else if (stash_write_s1[index]) begin
          stash_valid_q[index] <= token_s1.cmd.entry.valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      if (init_units_active) begin
        stash_key_q[index]    <= '0;
        stash_sub_id_q[index] <= '0;
      end else if (stash_write_s1[index]) begin
        stash_key_q[index]    <= token_s1.cmd.entry.key;
        stash_sub_id_q[index] <= token_s1.cmd.entry.sub_id;
      end
    end
  end

  // Compare the stash while the ways are read
  always_comb begin
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      stash_match_s1[index] = lookup_s1 && stash_valid_q[index]
          && (stash_key_q[index] == lookup_key_s1);
    end
  end

  // Keep the lowest matching stash index
  always_comb begin
    stash_hit_s1    = 1'b0;
    stash_index_s1  = '0;
    stash_sub_id_s1 = '0;
    for (int index = STASH_ENTRIES - 1; index >= 0; index--) begin
      if (stash_match_s1[index]) begin
        stash_hit_s1    = 1'b1;
        stash_index_s1  = STASH_W'(index);
        stash_sub_id_s1 = stash_sub_id_q[index];
      end
    end
  end

  // Read one stash entry
  always_comb begin
    stash_read_entry_s1 = '0;
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      if (stash_select_s1[index]) begin
        stash_read_entry_s1.valid  = stash_valid_q[index];
        stash_read_entry_s1.key    = stash_key_q[index];
        stash_read_entry_s1.sub_id = stash_sub_id_q[index];
      end
    end
  end

  // Advance S1 to S2 and register the SRAM outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      token_s2            <= token_s1;
      lookup_s2           <= lookup_s1;
      lookup_key_s2       <= lookup_key_s1;
      hash0_s2            <= hash0_s1;
      hash1_s2            <= hash1_s1;
      way_data_s2         <= way_read_data_s1;
      stash_hit_s2        <= stash_hit_s1;
      stash_index_s2      <= stash_index_s1;
      stash_sub_id_s2     <= stash_sub_id_s1;
      stash_read_entry_s2 <= stash_read_entry_s1;
    end
  end

  // Compare the way entries with the key
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int slot = 0; slot < ENTRIES_PER_BUCKET; slot++) begin
        way_entry_s2[way*ENTRIES_PER_BUCKET+slot] = way_data_s2[way][slot];
      end
    end
    for (int index = 0; index < WAY_SLOTS; index++) begin
      way_match_s2[index] = lookup_s2 && way_entry_s2[index].valid
          && (way_entry_s2[index].key == lookup_key_s2);
    end
  end

  // Keep the first way match, the stash only when no way matches
  always_comb begin
    logic found;
    found = 1'b0;
    for (int index = 0; index < WAY_SLOTS; index++) begin
      way_first_s2[index] = way_match_s2[index] && !found;
      found = found || way_match_s2[index];
    end
    way_hit_s2   = found;
    match_hit_s2 = way_hit_s2 || stash_hit_s2;
  end

  // Encode the winner, whose key is the lookup key, so only its sub_id needs a multiplexer
  always_comb begin
    match_entry_s2        = '0;
    match_entry_s2.valid  = match_hit_s2;
    match_entry_s2.key    = match_hit_s2 ? lookup_key_s2 : '0;
    match_entry_s2.sub_id = way_hit_s2 ? '0 : stash_sub_id_s2;
    match_way_s2          = 1'b0;
    match_slot_s2         = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int slot = 0; slot < ENTRIES_PER_BUCKET; slot++) begin
        if (way_first_s2[way*ENTRIES_PER_BUCKET+slot]) begin
          match_entry_s2.sub_id = match_entry_s2.sub_id | way_data_s2[way][slot].sub_id;
          match_way_s2          = match_way_s2 | way[0];
          match_slot_s2         = match_slot_s2 | slot[0];
        end
      end
    end
  end

  // Build the host command result
  always_comb begin
    table_result_s2 = '0;
    if (token_s2.host) begin
      unique case (token_s2.cmd.opcode)
        CMD_LOOKUP: begin
          table_result_s2.hit   = match_hit_s2;
          table_result_s2.entry = match_entry_s2;
          table_result_s2.hash0 = hash0_s2;
          table_result_s2.hash1 = hash1_s2;
          if (way_hit_s2) begin
            table_result_s2.way = match_way_s2;
            table_result_s2.slot = match_slot_s2;
            table_result_s2.bucket = BUCKET_W'(match_way_s2 ? hash1_s2[ADDR_W-1:0]
                                                            : hash0_s2[ADDR_W-1:0]);
          end else if (stash_hit_s2) begin
            table_result_s2.in_stash    = 1'b1;
            table_result_s2.stash_index = stash_index_s2;
          end
        end
        CMD_ENTRY_READ: begin
          table_result_s2.entry = way_data_s2[token_s2.cmd.way][token_s2.cmd.slot];
        end
        CMD_STASH_READ: begin
          table_result_s2.entry = stash_read_entry_s2;
        end
        default: begin
        end
      endcase
    end
  end

  // Assemble the outgoing token
  always_comb begin
    match_token_s2              = '0;
    match_token_s2.token        = token_s2;
    match_token_s2.table_result = table_result_s2;
    if (!token_s2.host) begin
      match_token_s2.hit    = match_hit_s2;
      match_token_s2.sub_id = match_entry_s2.sub_id;
    end
  end

  // Register S2 into S3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      match_token_s3 <= match_token_s2;
    end
  end

  always_comb begin
    table_rmw_token_s3             = match_token_s3;
    table_rmw_token_s3.token.valid = valid_s3;
  end

endmodule
