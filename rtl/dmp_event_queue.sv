// Timestamped event queue

module dmp_event_queue
  import dmp_pkg::*;
#(
    parameter int unsigned QUEUE_RECORDS = QUEUE_DEPTH
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic        [RECORDS_PER_CYCLE-1:0] sup_queue_valid,
    input  dmp_record_t [RECORDS_PER_CYCLE-1:0] sup_queue_record,
    input  logic                                regs_queue_pop,
    input  logic                                regs_units_count_clear,
    output logic                                queue_regs_head_valid,
    output dmp_record_t                         queue_regs_head,
    output logic        [    QUEUE_LEVEL_W-1:0] queue_regs_level,
    output logic                                queue_regs_drop,
    output logic        [          COUNT_W-1:0] queue_regs_drop_count
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_SEL_W = 2;
  localparam int unsigned BANK_DEPTH = QUEUE_RECORDS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned INDEX_W = BANK_ADDR_W + BANK_SEL_W + 1;
  localparam int unsigned HELD_W = $clog2(QUEUE_RECORDS + 1);
  localparam int unsigned STAGE_DEPTH = 16;
  localparam int unsigned STAGE_PTR_W = 4;
  localparam int unsigned STAGE_COUNT_W = STAGE_PTR_W + 1;
  localparam int unsigned DRAIN_MAX = 4;
  localparam int unsigned DRAIN_COUNT_W = 3;
  localparam int unsigned HEAD_SLOTS = 8;
  localparam int unsigned HEAD_SLOT_W = 3;
  localparam int unsigned ROOM_W = HEAD_SLOT_W + 1;
  localparam int unsigned ARRIVAL_COUNT_W = 2;

  typedef logic [INDEX_W-1:0] record_count_t;
  typedef logic [INDEX_W-2:0] record_index_t;

  if ((QUEUE_RECORDS < 2 * BANKS) || (QUEUE_RECORDS != (1 << (INDEX_W - 1)))) begin : g_size_check
    $error("QUEUE_RECORDS must be a power of two of at least 8");
  end

  // Records registered at the unit edge
  logic          [RECORDS_PER_CYCLE-1:0] arrival_valid_q;
  dmp_record_t   [RECORDS_PER_CYCLE-1:0] arrival_record_q;

  // Occupancy and acceptance
  logic          [           HELD_W-1:0] queue_held_q;
  logic          [RECORDS_PER_CYCLE-1:0] arrival_room;
  logic          [RECORDS_PER_CYCLE-1:0] arrival_accept;
  logic          [RECORDS_PER_CYCLE-1:0] arrival_drop;
  logic          [  ARRIVAL_COUNT_W-1:0] arrival_rank           [RECORDS_PER_CYCLE];
  logic          [  ARRIVAL_COUNT_W-1:0] arrival_accept_count;
  logic          [  ARRIVAL_COUNT_W-1:0] arrival_drop_count;
  logic          [  ARRIVAL_COUNT_W-1:0] arrival_accept_count_q;
  logic                                  queue_pop;

  // Staging FIFO
  dmp_record_t   [      STAGE_DEPTH-1:0] stage_record_q;
  logic          [      STAGE_PTR_W-1:0] stage_head_q;
  logic          [      STAGE_PTR_W-1:0] stage_tail_q;
  logic          [    STAGE_COUNT_W-1:0] stage_count_q;
  logic          [      STAGE_DEPTH-1:0] stage_write_enable;
  dmp_record_t   [      STAGE_DEPTH-1:0] stage_write_record;

  // Record indexes and the distances between them
  record_index_t                         queue_write_index_q;
  record_index_t                         queue_fetch_index_q;
  logic          [      HEAD_SLOT_W-1:0] queue_head_slot_q;
  record_count_t                         bank_records_q;
  record_count_t                         head_distance_q;

  // Drain and prefetch decisions
  logic          [    DRAIN_COUNT_W-1:0] read_count;
  logic          [           ROOM_W-1:0] head_fetched_q;
  logic          [           ROOM_W-1:0] head_room;
  logic          [    DRAIN_COUNT_W-1:0] write_capacity;
  logic                                  read_go;
  logic          [    DRAIN_COUNT_W-1:0] read_taken;
  logic                                  bypass_open;
  logic          [        DRAIN_MAX-1:0] drain_take;
  logic          [        DRAIN_MAX-1:0] drain_bypass;
  logic          [    DRAIN_COUNT_W-1:0] drain_count;
  logic          [    DRAIN_COUNT_W-1:0] bypass_count;

  // Banks
  logic          [            BANKS-1:0] bank_write;
  logic          [            BANKS-1:0] bank_read;
  logic          [      BANK_ADDR_W-1:0] bank_address           [            BANKS];
  dmp_record_t   [            BANKS-1:0] bank_drain_record;
  dmp_record_t   [            BANKS-1:0] bank_read_record;
  logic          [            BANKS-1:0] bank_land_q;
  logic          [            BANKS-1:0] bank_land_upper_q;
  logic          [            BANKS-1:0] bank_read_upper;

  // Head slots
  dmp_record_t   [       HEAD_SLOTS-1:0] head_record_q;
  logic          [       HEAD_SLOTS-1:0] head_bypass;
  logic          [       HEAD_SLOTS-1:0] head_land;
  logic          [      HEAD_SLOT_W-1:0] head_slot;

  // Level and drops
  logic          [           HELD_W-1:0] queue_level_q;
  logic                                  queue_drop_q;
  logic          [          COUNT_W-1:0] queue_drop_count_q;

  // Register the records here rather than in supervision, which already drives
  // them from flops. The boundary is then flop to flop with no logic on either side.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid_q <= '0;
    end else begin
      arrival_valid_q <= sup_queue_valid;
    end
  end

  always_ff @(posedge clk) begin
    arrival_record_q <= sup_queue_record;
  end

  assign queue_pop = regs_queue_pop && (queue_level_q != '0);

  // Admit arrivals in order while there is room
  always_comb begin
    logic [ARRIVAL_COUNT_W-1:0] taken;
    for (int rank = 0; rank < RECORDS_PER_CYCLE; rank++) begin
      arrival_room[rank] = queue_held_q < HELD_W'(QUEUE_RECORDS - rank);
    end
    taken              = '0;
    arrival_drop_count = '0;
    arrival_accept     = '0;
    arrival_drop       = '0;
    for (int position = 0; position < RECORDS_PER_CYCLE; position++) begin
      arrival_rank[position] = taken;
      if (arrival_valid_q[position]) begin
        if (arrival_room[taken]) begin
          arrival_accept[position] = 1'b1;
          taken = taken + 1'b1;
        end else begin
          arrival_drop[position] = 1'b1;
          arrival_drop_count = arrival_drop_count + 1'b1;
        end
      end
    end
    arrival_accept_count = taken;
  end

  // Place accepted records at the staging tail
  always_comb begin
    stage_write_enable = '0;
    stage_write_record = '0;
    for (int position = 0; position < RECORDS_PER_CYCLE; position++) begin
      if (arrival_accept[position]) begin
        stage_write_enable[stage_tail_q+STAGE_PTR_W'(arrival_rank[position])] = 1'b1;
        stage_write_record[stage_tail_q+STAGE_PTR_W'(arrival_rank[position])] =
            arrival_record_q[position];
      end
    end
  end

  // Prefetch whole groups so a read never shares a bank with a write
  assign head_room = ROOM_W'(HEAD_SLOTS) - head_fetched_q;
  assign read_count = (bank_records_q >= record_count_t'(DRAIN_MAX)) ? DRAIN_COUNT_W'(DRAIN_MAX)
      : DRAIN_COUNT_W'(bank_records_q);
  assign read_go = (bank_records_q != '0) && (head_room >= ROOM_W'(read_count));
  assign read_taken = read_go ? read_count : '0;
  assign write_capacity = DRAIN_COUNT_W'(DRAIN_MAX) - read_taken;

  // Bypass the banks once this cycle's read has emptied them
  assign bypass_open = (bank_records_q == '0)
      || (read_go && (bank_records_q <= record_count_t'(DRAIN_MAX)));

  // Drain the staging front in order, to the head slots or the banks
  always_comb begin
    logic drain_open;
    drain_open = 1'b1;
    for (int position = 0; position < DRAIN_MAX; position++) begin
      drain_bypass[position] = bypass_open
          && (head_distance_q < record_count_t'(HEAD_SLOTS - position));
      drain_open = drain_open && (STAGE_COUNT_W'(position) < stage_count_q)
          && (drain_bypass[position] || (DRAIN_COUNT_W'(position) < write_capacity));
      drain_take[position] = drain_open;
    end
  end

  always_comb begin
    drain_count  = '0;
    bypass_count = '0;
    for (int position = 0; position < DRAIN_MAX; position++) begin
      drain_count  = drain_count + DRAIN_COUNT_W'(drain_take[position]);
      bypass_count = bypass_count + DRAIN_COUNT_W'(drain_take[position] && drain_bypass[position]);
    end
  end

  // Map drain positions and prefetch reads onto banks
  always_comb begin
    logic [ BANK_SEL_W-1:0] write_offset;
    logic [ BANK_SEL_W-1:0] read_offset;
    logic [HEAD_SLOT_W-1:0] read_slot;
    for (int bank = 0; bank < BANKS; bank++) begin
      write_offset = BANK_SEL_W'(bank) - queue_write_index_q[BANK_SEL_W-1:0];
      read_offset = BANK_SEL_W'(bank) - queue_fetch_index_q[BANK_SEL_W-1:0];
      read_slot = queue_fetch_index_q[HEAD_SLOT_W-1:0] + HEAD_SLOT_W'(read_offset);
      bank_drain_record[bank] = stage_record_q[stage_head_q+STAGE_PTR_W'(write_offset)];
      bank_write[bank] = drain_take[write_offset] && !drain_bypass[write_offset];
      bank_read[bank] = read_go && (DRAIN_COUNT_W'(read_offset) < read_count);
      bank_read_upper[bank] = read_slot[HEAD_SLOT_W-1];
      if (bank_write[bank]) begin
        bank_address[bank] = queue_write_index_q[INDEX_W-2:BANK_SEL_W]
            + BANK_ADDR_W'(BANK_SEL_W'(bank) < queue_write_index_q[BANK_SEL_W-1:0]);
      end else begin
        bank_address[bank] = queue_fetch_index_q[INDEX_W-2:BANK_SEL_W]
            + BANK_ADDR_W'(BANK_SEL_W'(bank) < queue_fetch_index_q[BANK_SEL_W-1:0]);
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    dmp_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RECORD_W)
    ) u_bank (
        .clk           (clk),
        .mem_enable    (bank_write[bank] || bank_read[bank]),
        .mem_write     (bank_write[bank]),
        .mem_address   (bank_address[bank]),
        .mem_write_data(bank_drain_record[bank]),
        .mem_write_mask({RECORD_W{1'b1}}),
        .mem_read_data (bank_read_record[bank])
    );
  end

  // Steer bypassed and landing records into their head slots
  always_comb begin
    logic [HEAD_SLOT_W-1:0] offset;
    for (int slot = 0; slot < HEAD_SLOTS; slot++) begin
      offset = HEAD_SLOT_W'(slot) - queue_write_index_q[HEAD_SLOT_W-1:0];
      head_bypass[slot] = (offset < HEAD_SLOT_W'(DRAIN_MAX))
          && drain_take[offset[BANK_SEL_W-1:0]] && drain_bypass[offset[BANK_SEL_W-1:0]];
      head_land[slot] = bank_land_q[slot%BANKS]
          && (bank_land_upper_q[slot%BANKS] == (slot >= BANKS));
    end
  end

  assign head_slot = queue_head_slot_q;

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_held_q           <= '0;
      queue_level_q          <= '0;
      arrival_accept_count_q <= '0;
      stage_head_q           <= '0;
      stage_tail_q           <= '0;
      stage_count_q          <= '0;
      queue_write_index_q    <= '0;
      queue_fetch_index_q    <= '0;
      queue_head_slot_q      <= '0;
      bank_records_q         <= '0;
      head_distance_q        <= '0;
      head_fetched_q         <= '0;
      bank_land_q            <= '0;
      bank_land_upper_q      <= '0;
      queue_drop_q           <= 1'b0;
      queue_drop_count_q     <= '0;
    end else begin
      queue_held_q <= queue_held_q + HELD_W'(arrival_accept_count) - HELD_W'(queue_pop);
      queue_level_q <= queue_level_q + HELD_W'(arrival_accept_count_q) - HELD_W'(queue_pop);
      arrival_accept_count_q <= arrival_accept_count;
      stage_head_q <= stage_head_q + STAGE_PTR_W'(drain_count);
      stage_tail_q <= stage_tail_q + STAGE_PTR_W'(arrival_accept_count);
      stage_count_q <= stage_count_q + STAGE_COUNT_W'(arrival_accept_count)
          - STAGE_COUNT_W'(drain_count);
      queue_write_index_q <= queue_write_index_q + record_index_t'(drain_count);
      queue_fetch_index_q <= queue_fetch_index_q + record_index_t'(read_taken)
          + record_index_t'(bypass_count);
      queue_head_slot_q <= queue_head_slot_q + HEAD_SLOT_W'(queue_pop);
      bank_records_q <= bank_records_q + record_count_t'(drain_count)
          - record_count_t'(bypass_count) - record_count_t'(read_taken);
      head_distance_q <= head_distance_q + record_count_t'(drain_count)
          - record_count_t'(queue_pop);
      head_fetched_q <= head_fetched_q + ROOM_W'(read_taken) + ROOM_W'(bypass_count)
          - ROOM_W'(queue_pop);
      bank_land_q <= bank_read;
      bank_land_upper_q <= bank_read_upper;
      queue_drop_q <= arrival_drop != '0;
      if (regs_units_count_clear) begin
        queue_drop_count_q <= '0;
      end else begin
        queue_drop_count_q <= queue_drop_count_q + COUNT_W'(arrival_drop_count);
      end
    end
  end

  // Record storage, always written before it is read
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < STAGE_DEPTH; entry++) begin
      if (stage_write_enable[entry]) begin
        stage_record_q[entry] <= stage_write_record[entry];
      end
    end
    for (int slot = 0; slot < HEAD_SLOTS; slot++) begin
      if (head_bypass[slot]) begin
        head_record_q[slot] <= bank_drain_record[slot%BANKS];
      end else if (head_land[slot]) begin
        head_record_q[slot] <= bank_read_record[slot%BANKS];
      end
    end
  end

  // Outputs
  assign queue_regs_head_valid = queue_level_q != '0;
  assign queue_regs_head = queue_regs_head_valid ? head_record_q[head_slot] : '0;
  assign queue_regs_level = QUEUE_LEVEL_W'(queue_level_q);
  assign queue_regs_drop = queue_drop_q;
  assign queue_regs_drop_count = queue_drop_count_q;

endmodule
