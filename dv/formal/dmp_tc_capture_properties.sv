// Capture drain proof

module dmp_tc_capture_properties
  import dmp_tc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic           [NUM_SOURCES-1:0] source_queue_valid,
    input dmp_tc_record_t [NUM_SOURCES-1:0] source_queue_record,
    input logic                             regs_queue_pop,
    input logic                             track_now
);

  localparam int unsigned AHEAD_W = 6;
  localparam int unsigned SETTLE_CYCLES = 4;

  // Source chosen once for the whole trace and never written
  logic [SOURCE_W-1:0] track_source_q;
  always_ff @(posedge clk) track_source_q <= track_source_q;

  logic                         queue_regs_head_valid;
  dmp_tc_record_t               queue_regs_head;
  logic           [LEVEL_W-1:0] queue_regs_level;
  logic                         queue_regs_drop;

  dmp_tc_capture_queue u_queue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .source_queue_valid   (source_queue_valid),
      .source_queue_record  (source_queue_record),
      .regs_queue_pop       (regs_queue_pop),
      .queue_regs_head_valid(queue_regs_head_valid),
      .queue_regs_head      (queue_regs_head),
      .queue_regs_level     (queue_regs_level),
      .queue_regs_drop      (queue_regs_drop)
  );

  logic                             started_q = 1'b0;
  logic           [   SOURCE_W-1:0] visit_q;
  logic           [NUM_SOURCES-1:0] pending_q;
  logic           [NUM_SOURCES-1:0] entering;
  logic           [    AHEAD_W-1:0] held_q;
  logic                             popping;
  logic                             popped_q;
  logic                             popped_earlier_q;

  // Tracked record
  logic                             offered_q;
  logic                             entered_q;
  logic                             done_q;
  dmp_tc_record_t                   record_q;
  logic           [    AHEAD_W-1:0] ahead_q;
  logic           [            2:0] settle_q;
  logic                             track_offer;
  logic                             track_enter;

  always_ff @(posedge clk) started_q <= 1'b1;

  // Start in reset and stay out of it
  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Sources offer a record only once the last one has entered, and the host pops at most
  // every third cycle, as it reads a record before it pops it
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (pending_q[source]) assume (!source_queue_valid[source]);
    end
    if (popped_q || popped_earlier_q) assume (!regs_queue_pop);
  end

  // Every other record is zero, so the tracked one can only be told apart by its place
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!(track_offer && SOURCE_W'(source) == track_source_q)) begin
        assume (source_queue_record[source] == '0);
      end
    end
    if (track_offer) assume (source_queue_record[track_source_q] != '0);
  end

  // Drain order of the specification
  always_comb begin
    entering = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      entering[source] = visit_q == SOURCE_W'(source)
          && (pending_q[source] || source_queue_valid[source]);
    end
  end

  assign popping = regs_queue_pop && queue_regs_head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_q   <= '0;
      pending_q <= '0;
      held_q    <= '0;
      popped_q  <= 1'b0;
      popped_earlier_q <= 1'b0;
    end else begin
      visit_q   <= visit_q + 1'b1;
      pending_q <= (pending_q | source_queue_valid) & ~entering;
      held_q    <= held_q + AHEAD_W'(|entering) - AHEAD_W'(popping);
      popped_q  <= regs_queue_pop;
      popped_earlier_q <= popped_q;
    end
  end

  // Follow one record of the chosen source to the head
  assign track_offer = track_now && !offered_q && source_queue_valid[track_source_q];
  assign track_enter = (offered_q || track_offer) && !entered_q && visit_q == track_source_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
      entered_q <= 1'b0;
      done_q    <= 1'b0;
      ahead_q   <= '0;
      settle_q  <= '0;
    end else begin
      if (track_offer) begin
        offered_q <= 1'b1;
        record_q  <= source_queue_record[track_source_q];
      end
      if (track_enter) begin
        entered_q <= 1'b1;
        ahead_q   <= held_q - AHEAD_W'(popping);
      end else if (entered_q && popping && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (entered_q && !done_q && ahead_q == '0 && popping) done_q <= 1'b1;
      if (entered_q && settle_q != 3'(SETTLE_CYCLES)) settle_q <= settle_q + 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin

      // Nothing is dropped short of a full queue
      assert (!queue_regs_drop);

      // The tracked record is popped in its place
      if (entered_q && !done_q && ahead_q == '0 && popping) assert (queue_regs_head == record_q);

      // It is at the head once settled, two cycles after the last pop
      if (entered_q && !done_q && ahead_q == '0 && settle_q == 3'(SETTLE_CYCLES) && !popped_q
          && !popped_earlier_q) begin
        assert (queue_regs_head_valid);
        assert (queue_regs_head == record_q);
      end

      // No head shows without a record held
      if (held_q == '0 && !popped_q && !popped_earlier_q) assert (!queue_regs_head_valid);
    end
  end

endmodule
