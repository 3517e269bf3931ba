// Interrupt status and line

module dmp_regs_irq
  import dmp_pkg::*;
  import dmp_regs_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [        TOD_W-1:0] tod_ns,
    input  logic                     head_valid,
    input  logic [        TOD_W-1:0] head_timestamp,
    input  logic [QUEUE_LEVEL_W-1:0] queue_level,
    input  logic [QUEUE_LEVEL_W-1:0] queue_threshold,
    input  logic [   APB_DATA_W-1:0] queue_age_limit,
    input  logic [        INT_W-1:0] int_enable,
    input  logic [        INT_W-1:0] int_set,
    input  logic [        INT_W-1:0] int_clear,
    output logic [        INT_W-1:0] int_status,
    output logic                     irq
);

  localparam int unsigned AGE_LOW_W = APB_DATA_W;
  localparam int unsigned AGE_HIGH_W = TOD_W - AGE_LOW_W;

  logic                  level_reached;
  logic                  age_valid_q;
  logic [   AGE_LOW_W:0] age_low_q;
  logic [AGE_HIGH_W-1:0] age_high_q;
  logic                  age_borrow;
  logic                  age_reached;
  logic [     INT_W-1:0] sticky_q;

  // Queue level source
  assign level_reached = (queue_level != '0) && (queue_level >= queue_threshold);

  // Register the head age ahead of the limit compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_valid_q <= 1'b0;
    end else begin
      age_valid_q <= head_valid;
    end
  end

  // Subtract the halves apart and apply the low borrow at the compare, which
  // keeps a 64-bit carry chain off the path from the tod_ns port
  always_ff @(posedge clk) begin
    age_low_q  <= {1'b0, tod_ns[AGE_LOW_W-1:0]} - {1'b0, head_timestamp[AGE_LOW_W-1:0]};
    age_high_q <= tod_ns[TOD_W-1:AGE_LOW_W] - head_timestamp[TOD_W-1:AGE_LOW_W];
  end

  // Compare the age with the limit, the high half of the age being zero
  // exactly when the high difference equals the borrow
  assign age_borrow = age_low_q[AGE_LOW_W];
  assign age_reached = age_valid_q && ((age_high_q != AGE_HIGH_W'(age_borrow))
      || (age_low_q[AGE_LOW_W-1:0] >= queue_age_limit));

  // Sticky sources, a new event wins over a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= ((sticky_q & ~int_clear) | int_set) & INT_STICKY_MASK;
    end
  end

  always_comb begin
    int_status                  = sticky_q;
    int_status[INT_QUEUE_LEVEL] = level_reached;
    int_status[INT_QUEUE_AGE]   = age_reached;
  end

  // Drive the line from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(int_status & int_enable);
    end
  end

endmodule
