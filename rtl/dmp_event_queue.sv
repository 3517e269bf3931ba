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

  typedef logic [INDEX_W-1:0] record_index_t;

  if ((QUEUE_RECORDS < 2 * BANKS) || (QUEUE_RECORDS != (1 << (INDEX_W - 1)))) begin : g_size_check
    $error("QUEUE_RECORDS must be a power of two of at least 8");
  end

  // Occupancy and acceptance
  logic          [           HELD_W-1:0] queue_held_q;
  logic          [           HELD_W-1:0] queue_free;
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

  // Record indexes
  record_index_t                         queue_write_index_q;
  record_index_t                         queue_fetch_index_q;
  record_index_t                         queue_head_index_q;
  record_index_t                         bank_records;
  record_index_t                         fetch_after_read;

  // Drain and prefetch decisions
  logic          [    DRAIN_COUNT_W-1:0] read_count;
  logic          [           ROOM_W-1:0] head_fetched;
  logic          [           ROOM_W-1:0] head_room;
  logic          [    DRAIN_COUNT_W-1:0] write_capacity;
  logic                                  read_go;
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

  assign queue_pop = regs_queue_pop && (queue_level_q != '0);

  // Admit arrivals in order while there is room
  always_comb begin
    logic [ARRIVAL_COUNT_W-1:0] taken;
    queue_free         = HELD_W'(QUEUE_RECORDS) - queue_held_q;
    taken              = '0;
    arrival_drop_count = '0;
    arrival_accept     = '0;
    arrival_drop       = '0;
    for (int position = 0; position < RECORDS_PER_CYCLE; position++) begin
      arrival_rank[position] = taken;
      if (sup_queue_valid[position]) begin
        if (HELD_W'(taken) < queue_free) begin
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
            sup_queue_record[position];
      end
    end
  end

  // Prefetch whole groups so a read never shares a bank with a write
  assign bank_records = queue_write_index_q - queue_fetch_index_q;
  assign head_fetched = ROOM_W'(queue_fetch_index_q - queue_head_index_q);
  assign head_room = ROOM_W'(HEAD_SLOTS) - head_fetched;
  assign read_count = (bank_records >= record_index_t'(DRAIN_MAX)) ? DRAIN_COUNT_W'(DRAIN_MAX)
      : DRAIN_COUNT_W'(bank_records);
  assign read_go = (bank_records != '0) && (head_room >= ROOM_W'(read_count));
  assign fetch_after_read = queue_fetch_index_q + (read_go ? record_index_t'(read_count) : '0);
  assign write_capacity = read_go ? DRAIN_COUNT_W'(DRAIN_MAX) - read_count
      : DRAIN_COUNT_W'(DRAIN_MAX);

  // Drain the staging front in order, to the head slots or the banks
  always_comb begin
    logic          drain_open;
    record_index_t distance;
    drain_open = 1'b1;
    for (int position = 0; position < DRAIN_MAX; position++) begin
      distance = queue_write_index_q + record_index_t'(position) - queue_head_index_q;
      drain_bypass[position] = (fetch_after_read == queue_write_index_q)
          && (distance < record_index_t'(HEAD_SLOTS));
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
    logic          [BANK_SEL_W-1:0] write_offset;
    logic          [BANK_SEL_W-1:0] read_offset;
    record_index_t                  read_index;
    for (int bank = 0; bank < BANKS; bank++) begin
      write_offset = BANK_SEL_W'(bank) - queue_write_index_q[BANK_SEL_W-1:0];
      read_offset = BANK_SEL_W'(bank) - queue_fetch_index_q[BANK_SEL_W-1:0];
      read_index = queue_fetch_index_q + record_index_t'(read_offset);
      bank_drain_record[bank] = stage_record_q[stage_head_q+STAGE_PTR_W'(write_offset)];
      bank_write[bank] = drain_take[write_offset] && !drain_bypass[write_offset];
      bank_read[bank] = read_go && (DRAIN_COUNT_W'(read_offset) < read_count);
      bank_read_upper[bank] = read_index[HEAD_SLOT_W-1];
      bank_address[bank] = bank_write[bank]
          ? BANK_ADDR_W'((queue_write_index_q + record_index_t'(write_offset)) >> BANK_SEL_W)
          : BANK_ADDR_W'(read_index >> BANK_SEL_W);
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

  assign head_slot = queue_head_index_q[HEAD_SLOT_W-1:0];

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
      queue_head_index_q     <= '0;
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
      queue_fetch_index_q <= fetch_after_read + record_index_t'(bypass_count);
      queue_head_index_q <= queue_head_index_q + record_index_t'(queue_pop);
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
