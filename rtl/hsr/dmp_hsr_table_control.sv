// Duplicate table initialization, flush, age and sweep control

module dmp_hsr_table_control
  import dmp_hsr_pkg::*;
#(
    parameter  int unsigned BUCKETS    = NUM_BUCKETS,
    parameter  int unsigned STAMP_UNIT = STAMP_UNIT_CYCLES,
    localparam int unsigned ADDRESS_W  = $clog2(BUCKETS)
) (
    input logic clk,
    input logic rst_n,

    // Flush request and sweep steps
    input logic regs_table_flush_start,
    input logic sweep_step_s0,

    // Table clearing
    output logic                 clear_write,
    output logic [ADDRESS_W-1:0] clear_address,
    output logic                 flush_busy,
    output logic                 ready,

    // Age and sweep position
    output logic [    AGE_W-1:0] stamp_now,
    output logic [    AGE_W-1:0] stamp_next,
    output logic [ADDRESS_W-1:0] sweep_address
);

  // The stamp unit is a power of two, so the stamp is the top bits of the cycle count
  localparam int unsigned STAMP_SHIFT = $clog2(STAMP_UNIT);
  localparam int unsigned AGE_COUNT_W = AGE_W + STAMP_SHIFT;
  localparam int unsigned FLUSH_COUNT_W = ADDRESS_W + 1;

  // The two drain cycles keep every token whose read met the flush out of the table.
  localparam int unsigned FLUSH_DRAIN = 2;
  localparam int unsigned FLUSH_LAST = BUCKETS + FLUSH_DRAIN - 1;

  logic                     init_active_q;
  logic [    ADDRESS_W-1:0] init_count_q;
  logic                     ready_q;
  logic                     flush_busy_q;
  logic [FLUSH_COUNT_W-1:0] flush_count_q;
  logic                     flush_write;
  logic [  AGE_COUNT_W-1:0] age_count_q;
  logic [  AGE_COUNT_W-1:0] age_count_next;
  logic [        AGE_W-1:0] stamp_next_q;
  logic [    ADDRESS_W-1:0] sweep_address_q;

  // Clear every bucket once after reset, then raise ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_count_q  <= '0;
      ready_q       <= 1'b0;
    end else if (init_active_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == ADDRESS_W'(BUCKETS - 1)) begin
        init_active_q <= 1'b0;
        ready_q       <= 1'b1;
      end
    end
  end

  // Flush one bucket per cycle, then drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_q  <= 1'b0;
      flush_count_q <= '0;
    end else if (flush_busy_q) begin
      flush_count_q <= flush_count_q + 1'b1;
      if (flush_count_q == FLUSH_COUNT_W'(FLUSH_LAST)) flush_busy_q <= 1'b0;
    end else if (regs_table_flush_start && ready_q) begin
      flush_busy_q  <= 1'b1;
      flush_count_q <= '0;
    end
  end

  assign flush_write    = flush_busy_q && flush_count_q < FLUSH_COUNT_W'(BUCKETS);
  assign clear_write    = init_active_q || flush_write;
  assign clear_address  = init_active_q ? init_count_q : flush_count_q[ADDRESS_W-1:0];
  assign flush_busy     = flush_busy_q;
  assign ready          = ready_q;

  // Count cycles from ready for the age stamps. The stamp of the next cycle is kept in its
  // own register, so the forwarding compares do not start behind the 28-bit increment.
  assign age_count_next = age_count_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count_q  <= '0;
      stamp_next_q <= '0;
    end else if (ready_q) begin
      age_count_q  <= age_count_next;
      stamp_next_q <= AGE_W'((age_count_q + AGE_COUNT_W'(2)) >> STAMP_SHIFT);
    end
  end

  assign stamp_now  = age_count_q[AGE_COUNT_W-1:STAMP_SHIFT];
  assign stamp_next = stamp_next_q;

  // Step the sweeper one bucket per sweep token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_address_q <= '0;
    end else if (sweep_step_s0) begin
      sweep_address_q <= sweep_address_q + 1'b1;
    end
  end

  assign sweep_address = sweep_address_q;

endmodule
