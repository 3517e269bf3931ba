// Capture queue checker

module dmp_tc_capture_queue_checker
  import dmp_tc_pkg::*;
#(
    localparam int unsigned ADDRESS_W = $clog2(CAPTURE_DEPTH)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_SOURCES-1:0] source_queue_valid,
    input logic [NUM_SOURCES-1:0] hold_valid_q,
    input logic [NUM_SOURCES-1:0] source_drop,
    input logic [   SOURCE_W-1:0] drain_source_q,
    input logic                   drain_valid,
    input logic                   full_drop,
    input logic                   queue_regs_drop,
    input logic                   ram_write,
    input logic [  ADDRESS_W-1:0] write_address_q,
    input logic                   ram_read,
    input logic [  ADDRESS_W-1:0] read_address_q,
    input logic [    LEVEL_W-1:0] unread_count_q,
    input logic [    LEVEL_W-1:0] stored_count_q,
    input logic                   fetch_q,
    input logic                   head_valid_q,
    input logic                   next_valid_q,
    input logic                   pop,
    input logic                   entered_p1,
    input logic                   entered_p2,
    input logic [    LEVEL_W-1:0] queue_regs_level
);

  logic [SOURCE_W-1:0] visit_reference_q;
  logic [ LEVEL_W-1:0] slots_busy;

  // Count the visits from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_reference_q <= '0;
    end else begin
      visit_reference_q <= visit_reference_q + SOURCE_W'(1);
    end
  end

  assign slots_busy = LEVEL_W'(head_valid_q) + LEVEL_W'(next_valid_q) + LEVEL_W'(fetch_q);

  // Drain order
  a_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n) drain_source_q == visit_reference_q);

  // Holding registers
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    a_hold_leaves_on_visit :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_source_q == SOURCE_W'(source) |=> !hold_valid_q[source]);

    a_hold_only_offered :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        hold_valid_q[source]
    ) |-> $past(
        source_queue_valid[source]
    ));

    a_drop_while_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        source_drop[source] |-> hold_valid_q[source] && source_queue_valid[source]);
  end

  // One drop a cycle at most, so the single pulse counts every drop
  a_single_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({full_drop, source_drop}));

  a_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) queue_regs_drop == $past(
      full_drop || (source_drop != '0)
  ));

  a_drained_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> ram_write != full_drop);

  // Memory pointers and occupancy
  a_no_read_of_written_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_write && ram_read && (write_address_q == read_address_q)));

  a_read_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> unread_count_q != '0);

  a_write_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write |-> stored_count_q < LEVEL_W'(CAPTURE_DEPTH));

  a_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      unread_count_q[ADDRESS_W-1:0] == ADDRESS_W'(write_address_q - read_address_q));

  a_stored_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_count_q == unread_count_q + slots_busy);

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored_count_q <= LEVEL_W'(CAPTURE_DEPTH));

  // Head and next registers
  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slots_busy <= LEVEL_W'(2));

  a_next_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q |-> head_valid_q);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid_q);

  a_head_refilled :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_q && !pop |=> head_valid_q);

  // The level lags the stored count by the records of the last two writes
  a_level_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_count_q == queue_regs_level + LEVEL_W'(entered_p1) + LEVEL_W'(entered_p2));

  a_level_covers_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_regs_level >= LEVEL_W'(head_valid_q) + LEVEL_W'(next_valid_q));

  // Pops come at least two cycles apart, which leaves time for a refill
  a_head_when_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_regs_level != '0) && !$past(
      pop
  ) |-> head_valid_q);

endmodule

bind dmp_tc_capture_queue dmp_tc_capture_queue_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .source_queue_valid(source_queue_valid),
    .hold_valid_q      (hold_valid_q),
    .source_drop       (source_drop),
    .drain_source_q    (drain_source_q),
    .drain_valid       (drain_valid),
    .full_drop         (full_drop),
    .queue_regs_drop   (queue_regs_drop),
    .ram_write         (ram_write),
    .write_address_q   (write_address_q),
    .ram_read          (ram_read),
    .read_address_q    (read_address_q),
    .unread_count_q    (unread_count_q),
    .stored_count_q    (stored_count_q),
    .fetch_q           (fetch_q),
    .head_valid_q      (head_valid_q),
    .next_valid_q      (next_valid_q),
    .pop               (pop),
    .entered_p1        (entered_p1),
    .entered_p2        (entered_p2),
    .queue_regs_level  (queue_regs_level)
);
