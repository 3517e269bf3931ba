// Event queue checker

module dmp_event_queue_checker
  import dmp_pkg::*;
#(
    parameter int unsigned QUEUE_RECORDS = QUEUE_DEPTH,
    parameter int unsigned HELD_W = 12,
    parameter int unsigned STAGE_COUNT_W = 5,
    parameter int unsigned STAGE_BOUND = 11,
    parameter int unsigned INDEX_W = 12,
    parameter int unsigned ROOM_W = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic        [RECORDS_PER_CYCLE-1:0] sup_queue_valid,
    input dmp_record_t [RECORDS_PER_CYCLE-1:0] sup_queue_record,
    input logic                                regs_units_count_clear,
    input logic                                queue_regs_head_valid,
    input dmp_record_t                         queue_regs_head,
    input logic        [    QUEUE_LEVEL_W-1:0] queue_regs_level,
    input logic        [          COUNT_W-1:0] queue_regs_drop_count,
    input logic                                queue_pop,
    input logic        [RECORDS_PER_CYCLE-1:0] arrival_valid_q,
    input dmp_record_t [RECORDS_PER_CYCLE-1:0] arrival_record_q,
    input logic        [RECORDS_PER_CYCLE-1:0] arrival_accept,
    input logic        [RECORDS_PER_CYCLE-1:0] arrival_drop,
    input logic        [                  1:0] arrival_accept_count,
    input logic        [           HELD_W-1:0] queue_held_q,
    input logic        [    STAGE_COUNT_W-1:0] stage_count_q,
    input logic        [                  2:0] drain_count,
    input logic        [                  3:0] bank_write,
    input logic        [                  3:0] bank_read,
    input logic        [                  7:0] head_bypass,
    input logic        [                  7:0] head_land,
    input logic        [                  2:0] head_slot,
    input logic        [          INDEX_W-1:0] bank_records_q,
    input logic        [          INDEX_W-1:0] head_distance_q,
    input logic        [           ROOM_W-1:0] head_fetched_q
);

  localparam int unsigned STAGE_DEPTH = 16;

  logic        [                  7:0] slot_loaded_q;
  logic        [                  1:0] accept_count_q;
  logic                                head_loaded;
  logic                                held_matches_level;
  logic                                stage_fits;
  logic                                distances_agree;
  logic        [RECORDS_PER_CYCLE-1:0] port_valid_q;
  dmp_record_t [RECORDS_PER_CYCLE-1:0] port_record_q;
  logic                                arrival_follows_port;

  // Track which head slots hold a landed record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_loaded_q  <= '0;
      accept_count_q <= '0;
      port_valid_q   <= '0;
    end else begin
      accept_count_q <= arrival_accept_count;
      port_valid_q   <= sup_queue_valid;
      for (int slot = 0; slot < 8; slot++) begin
        if (head_bypass[slot] || head_land[slot]) begin
          slot_loaded_q[slot] <= 1'b1;
        end else if (queue_pop && (head_slot == 3'(slot))) begin
          slot_loaded_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Keep the port records of the previous cycle
  always_ff @(posedge clk) begin
    port_record_q <= sup_queue_record;
  end

  // Records are admitted exactly one cycle after they reach the ports
  always_comb begin
    arrival_follows_port = arrival_valid_q == port_valid_q;
    for (int position = 0; position < RECORDS_PER_CYCLE; position++) begin
      if (port_valid_q[position] && (arrival_record_q[position] != port_record_q[position])) begin
        arrival_follows_port = 1'b0;
      end
    end
  end

  assign head_loaded = slot_loaded_q[head_slot];
  assign held_matches_level = queue_held_q - HELD_W'(queue_regs_level) == HELD_W'(accept_count_q);
  assign stage_fits = (STAGE_COUNT_W + 1)'(stage_count_q) + (STAGE_COUNT_W + 1)'(arrival_accept_count)
      <= (STAGE_COUNT_W + 1)'(STAGE_DEPTH) + (STAGE_COUNT_W + 1)'(drain_count);

  // Records past the head are either in the banks or fetched, and with the
  // staging FIFO they make up the held count
  assign distances_agree = (head_fetched_q <= ROOM_W'(8))
      && (32'(bank_records_q) + 32'(head_fetched_q) == 32'(head_distance_q))
      && (32'(head_distance_q) + 32'(stage_count_q) == 32'(queue_held_q));

`ifdef FORMAL

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (queue_regs_level <= QUEUE_LEVEL_W'(QUEUE_RECORDS));
      assert (queue_held_q <= HELD_W'(QUEUE_RECORDS));
      assert (stage_fits);
      assert (stage_count_q <= STAGE_COUNT_W'(STAGE_BOUND));
      assert (queue_regs_head_valid == (queue_regs_level != '0));
      assert (!queue_regs_head_valid || head_loaded);
      assert ((bank_write & bank_read) == '0);
      assert (held_matches_level);
      assert ((arrival_accept & arrival_drop) == '0);
      assert (distances_agree);
      assert (arrival_follows_port);
    end
  end

`else

  // Hold the checks until the first reset, because flops start random in simulation
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end


  level_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      queue_regs_level <= QUEUE_LEVEL_W'(QUEUE_RECORDS) && queue_held_q <= HELD_W'(QUEUE_RECORDS));

  staging_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_fits);

  staging_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_count_q <= STAGE_COUNT_W'(STAGE_BOUND));

  head_valid_matches_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      queue_regs_head_valid == (queue_regs_level != '0));

  head_slot_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_regs_head_valid |-> head_loaded);

  bank_single_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (bank_write & bank_read) == '0);

  level_counts_after_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_matches_level);

  arrival_registered_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) arrival_follows_port);

  arrival_accepted_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (arrival_accept | arrival_drop) == arrival_valid_q && (arrival_accept & arrival_drop) == '0);

  distances_agree_with_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) distances_agree);

  drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arrival_drop[0] |-> queue_held_q == HELD_W'(QUEUE_RECORDS));

  // Follow accepted records in arrival order and compare the head
  dmp_record_t expected_records[$];
  logic [COUNT_W-1:0] expected_drop_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_records.delete();
      expected_drop_count <= '0;
    end else if (reset_seen) begin
      if (queue_regs_head_valid) begin
        head_in_arrival_order :
        assert (expected_records.size() != 0 && queue_regs_head == expected_records[0])
        else $error("event queue head %p is not the oldest record", queue_regs_head);
      end
      if (queue_pop && expected_records.size() != 0) begin
        void'(expected_records.pop_front());
      end
      for (int position = 0; position < RECORDS_PER_CYCLE; position++) begin
        if (arrival_accept[position]) begin
          expected_records.push_back(arrival_record_q[position]);
        end
      end
      drop_count_matches :
      assert (queue_regs_drop_count == expected_drop_count)
      else
        $error(
            "event queue drop count %0d, expected %0d", queue_regs_drop_count, expected_drop_count
        );
      if (regs_units_count_clear) begin
        expected_drop_count <= '0;
      end else begin
        expected_drop_count <= expected_drop_count + COUNT_W'($countones(arrival_drop));
      end
    end
  end

`endif

endmodule

bind dmp_event_queue dmp_event_queue_checker #(
    .QUEUE_RECORDS(QUEUE_RECORDS),
    .HELD_W       (HELD_W),
    .STAGE_COUNT_W(STAGE_COUNT_W),
    .INDEX_W      (INDEX_W),
    .ROOM_W       (ROOM_W)
) u_event_queue_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sup_queue_valid       (sup_queue_valid),
    .sup_queue_record      (sup_queue_record),
    .regs_units_count_clear(regs_units_count_clear),
    .queue_regs_head_valid (queue_regs_head_valid),
    .queue_regs_head       (queue_regs_head),
    .queue_regs_level      (queue_regs_level),
    .queue_regs_drop_count (queue_regs_drop_count),
    .queue_pop             (queue_pop),
    .arrival_valid_q       (arrival_valid_q),
    .arrival_record_q      (arrival_record_q),
    .arrival_accept        (arrival_accept),
    .arrival_drop          (arrival_drop),
    .arrival_accept_count  (arrival_accept_count),
    .queue_held_q          (queue_held_q),
    .stage_count_q         (stage_count_q),
    .drain_count           (drain_count),
    .bank_write            (bank_write),
    .bank_read             (bank_read),
    .head_bypass           (head_bypass),
    .head_land             (head_land),
    .head_slot             (head_slot),
    .bank_records_q        (bank_records_q),
    .head_distance_q       (head_distance_q),
    .head_fetched_q        (head_fetched_q)
);
