// Capture record queue

module dmp_tc_capture_queue
  import dmp_tc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [NUM_SOURCES-1:0] source_queue_valid,
    input  dmp_tc_record_t [NUM_SOURCES-1:0] source_queue_record,
    input  logic                             regs_queue_pop,
    output logic                             queue_regs_head_valid,
    output dmp_tc_record_t                   queue_regs_head,
    output logic           [    LEVEL_W-1:0] queue_regs_level,
    output logic                             queue_regs_drop
);

  localparam int unsigned ADDRESS_W = $clog2(CAPTURE_DEPTH);
  localparam int unsigned RECORD_W = $bits(dmp_tc_record_t);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(CAPTURE_DEPTH);

  // Holding registers and drain
  logic           [NUM_SOURCES-1:0] hold_valid_q;
  dmp_tc_record_t [NUM_SOURCES-1:0] hold_record_q;
  dmp_tc_record_t [NUM_SOURCES-1:0] source_candidate;
  logic           [NUM_SOURCES-1:0] source_visit;
  logic           [NUM_SOURCES-1:0] source_drop;
  logic           [   SOURCE_W-1:0] drain_source_q;
  logic                             drain_valid;
  dmp_tc_record_t                   drain_record;
  logic                             full_drop;
  logic                             drop_q;

  // Record memory
  logic                             queue_full;
  logic                             ram_write;
  logic           [  ADDRESS_W-1:0] write_address_q;
  logic                             ram_read;
  logic           [  ADDRESS_W-1:0] read_address_q;
  logic           [   RECORD_W-1:0] ram_read_data;
  logic           [    LEVEL_W-1:0] stored_count_q;
  logic           [    LEVEL_W-1:0] unread_count_q;

  // Head and next registers
  logic                             fetch_q;
  logic                             head_valid_q;
  dmp_tc_record_t                   head_q;
  logic                             next_valid_q;
  dmp_tc_record_t                   next_q;
  logic                             pop;
  logic                             head_free;
  logic                             head_take_next;
  logic                             head_take_fetch;
  logic                             next_take_fetch;
  logic           [            1:0] slots_busy;

  // Host-visible level
  logic                             entered_p1;
  logic                             entered_p2;
  logic           [    LEVEL_W-1:0] level_q;

  // Visit one source a cycle in a fixed order from reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_source_q <= '0;
    end else begin
      drain_source_q <= drain_source_q + SOURCE_W'(1);
    end
  end

  // Hold each record until its visit. An offer while the source still holds
  // a record is dropped, also in the cycle in which the held one leaves.
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    assign source_visit[source] = drain_source_q == SOURCE_W'(source);
    assign source_drop[source] = source_queue_valid[source] && hold_valid_q[source];
    assign source_candidate[source] = hold_valid_q[source] ? hold_record_q[source]
        : source_queue_record[source];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[source] <= 1'b0;
      end else if (source_visit[source]) begin
        hold_valid_q[source] <= 1'b0;
      end else if (source_queue_valid[source]) begin
        hold_valid_q[source] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!source_visit[source] && source_queue_valid[source] && !hold_valid_q[source]) begin
        hold_record_q[source] <= source_queue_record[source];
      end
    end
  end

  assign drain_valid = hold_valid_q[drain_source_q] || source_queue_valid[drain_source_q];
  assign drain_record = source_candidate[drain_source_q];

  // Write the drained record unless the queue is full
  assign queue_full = stored_count_q == FULL_LEVEL;
  assign ram_write = drain_valid && !queue_full;
  assign full_drop = drain_valid && queue_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= full_drop || (source_drop != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_q <= '0;
    end else if (ram_write) begin
      write_address_q <= write_address_q + ADDRESS_W'(1);
    end
  end

  // Read ahead while the head and next registers have room. A record in the
  // memory was written at an earlier edge, and a full memory refuses the
  // write, so no address is read in the cycle it is written.
  assign slots_busy = 2'(head_valid_q) + 2'(next_valid_q) + 2'(fetch_q);
  assign ram_read   = (unread_count_q != '0) && (slots_busy <= 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address_q <= '0;
    end else if (ram_read) begin
      read_address_q <= read_address_q + ADDRESS_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_count_q <= '0;
    end else if (ram_write != ram_read) begin
      unread_count_q <= ram_write ? unread_count_q + LEVEL_W'(1) : unread_count_q - LEVEL_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_count_q <= '0;
    end else if (ram_write != pop) begin
      stored_count_q <= ram_write ? stored_count_q + LEVEL_W'(1) : stored_count_q - LEVEL_W'(1);
    end
  end

  dmp_ram_2p #(
      .DEPTH(CAPTURE_DEPTH),
      .WIDTH(RECORD_W)
  ) u_record_ram (
      .clk          (clk),
      .write_enable (ram_write),
      .write_address(write_address_q),
      .write_data   (drain_record),
      .write_mask   ({RECORD_W{1'b1}}),
      .read_enable  (ram_read),
      .read_address (read_address_q),
      .read_data    (ram_read_data)
  );

  // Move a fetched record into the first free register at the next edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= ram_read;
    end
  end

  assign pop = regs_queue_pop && head_valid_q;
  assign head_free = !head_valid_q || pop;
  assign head_take_next = head_free && next_valid_q;
  assign head_take_fetch = head_free && !next_valid_q && fetch_q;
  assign next_take_fetch = fetch_q && !head_take_fetch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      head_valid_q <= !head_free || next_valid_q || fetch_q;
      next_valid_q <= head_free ? (next_valid_q && fetch_q) : (next_valid_q || fetch_q);
    end
  end

  // The memory output reaches these flops through one select only
  always_ff @(posedge clk) begin
    if (head_take_next) begin
      head_q <= next_q;
    end else if (head_take_fetch) begin
      head_q <= dmp_tc_record_t'(ram_read_data);
    end
    if (next_take_fetch) begin
      next_q <= dmp_tc_record_t'(ram_read_data);
    end
  end

  // Count a record for the host from the cycle its head register could show it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_p1 <= 1'b0;
      entered_p2 <= 1'b0;
    end else begin
      entered_p1 <= ram_write;
      entered_p2 <= entered_p1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (entered_p2 != pop) begin
      level_q <= entered_p2 ? level_q + LEVEL_W'(1) : level_q - LEVEL_W'(1);
    end
  end

  assign queue_regs_head_valid = head_valid_q;
  assign queue_regs_head = head_q;
  assign queue_regs_level = level_q;
  assign queue_regs_drop = drop_q;

endmodule
