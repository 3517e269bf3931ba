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
  localparam int unsigned CANDIDATES = WAY_SLOTS + STASH_ENTRIES;

  typedef dmp_entry_t [ENTRIES_PER_BUCKET-1:0] bucket_t;

  // S0 decode
  dmp_token_t                                        token_s0;
  logic                                              frame_lookup_s0;
  logic                                              host_lookup_s0;
  logic                                              lookup_s0;
  logic                                              entry_write_s0;
  logic                                              entry_read_s0;
  dmp_key_t                                          lookup_key_s0;
  logic              [     BUCKET_W-1:0]             hash0_s0;
  logic              [     BUCKET_W-1:0]             hash1_s0;

  // Way SRAM ports
  logic                                              init_clear;
  logic              [     NUM_WAYS-1:0]             way_enable_s0;
  logic              [     NUM_WAYS-1:0]             way_write_s0;
  logic              [     NUM_WAYS-1:0][ADDR_W-1:0] way_address_s0;
  bucket_t                                           way_write_data_s0;
  bucket_t                                           way_write_mask_s0;
  bucket_t           [     NUM_WAYS-1:0]             way_read_data_s1;

  // S1 and S2 pipeline
  logic                                              valid_s1;
  dmp_token_t                                        token_s1;
  logic                                              lookup_s1;
  dmp_key_t                                          lookup_key_s1;
  logic              [     BUCKET_W-1:0]             hash0_s1;
  logic              [     BUCKET_W-1:0]             hash1_s1;

  logic                                              valid_s2;
  dmp_token_t                                        token_s2;
  logic                                              lookup_s2;
  dmp_key_t                                          lookup_key_s2;
  logic              [     BUCKET_W-1:0]             hash0_s2;
  logic              [     BUCKET_W-1:0]             hash1_s2;
  bucket_t           [     NUM_WAYS-1:0]             way_data_s2;

  // Stash
  logic              [STASH_ENTRIES-1:0]             stash_valid_q;
  dmp_key_t          [STASH_ENTRIES-1:0]             stash_key_q;
  logic              [STASH_ENTRIES-1:0][ SUB_W-1:0] stash_sub_id_q;
  logic              [STASH_ENTRIES-1:0]             stash_select_s2;
  logic              [STASH_ENTRIES-1:0]             stash_write_s2;

  // S2 compare and select
  dmp_entry_t        [   CANDIDATES-1:0]             candidate_s2;
  logic              [   CANDIDATES-1:0]             candidate_match_s2;
  logic              [   CANDIDATES-1:0]             candidate_first_s2;
  logic                                              match_hit_s2;
  dmp_entry_t                                        match_entry_s2;
  logic                                              match_in_stash_s2;
  logic                                              match_way_s2;
  logic                                              match_slot_s2;
  logic              [      STASH_W-1:0]             match_stash_index_s2;
  dmp_entry_t                                        stash_read_entry_s2;
  dmp_table_result_t                                 table_result_s2;
  dmp_match_token_t                                  match_token_s2;

  // S3 output
  logic                                              valid_s3;
  dmp_match_token_t                                  match_token_s3;

  assign token_s0 = sched_table_token_s0;

  // Classify the S0 token
  always_comb begin
    frame_lookup_s0 = token_s0.valid && !token_s0.host && token_s0.desc.goose_ok;
    host_lookup_s0  = token_s0.valid && token_s0.host && (token_s0.cmd.opcode == CMD_LOOKUP);
    lookup_s0       = frame_lookup_s0 || host_lookup_s0;
    entry_write_s0  = token_s0.valid && token_s0.host && (token_s0.cmd.opcode == CMD_ENTRY_WRITE);
    entry_read_s0   = token_s0.valid && token_s0.host && (token_s0.cmd.opcode == CMD_ENTRY_READ);
  end

  // Select the key and the bucket indexes
  always_comb begin
    if (token_s0.host) begin
      lookup_key_s0 = token_s0.cmd.entry.key;
      hash0_s0      = dmp_hash0(token_s0.cmd.entry.key);
      hash1_s0      = dmp_hash1(token_s0.cmd.entry.key);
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

  always_ff @(posedge clk) begin
    if (token_s0.valid) begin
      token_s1      <= token_s0;
      lookup_s1     <= lookup_s0;
      lookup_key_s1 <= lookup_key_s0;
      hash0_s1      <= hash0_s0;
      hash1_s1      <= hash1_s0;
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
      token_s2      <= token_s1;
      lookup_s2     <= lookup_s1;
      lookup_key_s2 <= lookup_key_s1;
      hash0_s2      <= hash0_s1;
      hash1_s2      <= hash1_s1;
      way_data_s2   <= way_read_data_s1;
    end
  end

  // Stash write at S2 keeps it in S0 order with the lookups that compare it at S2
  always_comb begin
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      stash_select_s2[index] = token_s2.cmd.stash_index == STASH_W'(index);
      stash_write_s2[index] = valid_s2 && token_s2.host
          && (token_s2.cmd.opcode == CMD_STASH_WRITE) && stash_select_s2[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_valid_q <= '0;
    end else begin
      for (int index = 0; index < STASH_ENTRIES; index++) begin
        if (init_units_active) begin
          stash_valid_q[index] <= 1'b0;
        end else if (stash_write_s2[index]) begin
          stash_valid_q[index] <= token_s2.cmd.entry.valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      if (init_units_active) begin
        stash_key_q[index]    <= '0;
        stash_sub_id_q[index] <= '0;
      end else if (stash_write_s2[index]) begin
        stash_key_q[index]    <= token_s2.cmd.entry.key;
        stash_sub_id_q[index] <= token_s2.cmd.entry.sub_id;
      end
    end
  end

  // Gather the candidates in priority order
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int slot = 0; slot < ENTRIES_PER_BUCKET; slot++) begin
        candidate_s2[way*ENTRIES_PER_BUCKET+slot] = way_data_s2[way][slot];
      end
    end
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      candidate_s2[WAY_SLOTS+index].valid  = stash_valid_q[index];
      candidate_s2[WAY_SLOTS+index].key    = stash_key_q[index];
      candidate_s2[WAY_SLOTS+index].sub_id = stash_sub_id_q[index];
    end
  end

  // Compare every candidate with the key
  always_comb begin
    for (int index = 0; index < CANDIDATES; index++) begin
      candidate_match_s2[index] = lookup_s2 && candidate_s2[index].valid
          && (candidate_s2[index].key == lookup_key_s2);
    end
  end

  // Keep the first match only
  always_comb begin
    logic found;
    found = 1'b0;
    for (int index = 0; index < CANDIDATES; index++) begin
      candidate_first_s2[index] = candidate_match_s2[index] && !found;
      found = found || candidate_match_s2[index];
    end
  end

  // Encode the winner
  always_comb begin
    match_hit_s2         = |candidate_match_s2;
    match_entry_s2       = '0;
    match_in_stash_s2    = 1'b0;
    match_way_s2         = 1'b0;
    match_slot_s2        = 1'b0;
    match_stash_index_s2 = '0;
    for (int index = 0; index < CANDIDATES; index++) begin
      match_entry_s2 = match_entry_s2 | ({ENTRY_W{candidate_first_s2[index]}} & candidate_s2[index]);
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int slot = 0; slot < ENTRIES_PER_BUCKET; slot++) begin
        if (candidate_first_s2[way*ENTRIES_PER_BUCKET+slot]) begin
          match_way_s2  = match_way_s2 | way[0];
          match_slot_s2 = match_slot_s2 | slot[0];
        end
      end
    end
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      if (candidate_first_s2[WAY_SLOTS+index]) begin
        match_in_stash_s2    = 1'b1;
        match_stash_index_s2 = match_stash_index_s2 | STASH_W'(index);
      end
    end
  end

  // Read one stash entry
  always_comb begin
    stash_read_entry_s2 = '0;
    for (int index = 0; index < STASH_ENTRIES; index++) begin
      stash_read_entry_s2 = stash_read_entry_s2
          | ({ENTRY_W{stash_select_s2[index]}} & candidate_s2[WAY_SLOTS+index]);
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
          if (match_in_stash_s2) begin
            table_result_s2.in_stash    = 1'b1;
            table_result_s2.stash_index = match_stash_index_s2;
          end else if (match_hit_s2) begin
            table_result_s2.way = match_way_s2;
            table_result_s2.slot = match_slot_s2;
            table_result_s2.bucket = BUCKET_W'(match_way_s2 ? hash1_s2[ADDR_W-1:0]
                                                            : hash0_s2[ADDR_W-1:0]);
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
      match_token_s2.sub_id = match_hit_s2 ? match_entry_s2.sub_id : '0;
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
