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

  logic             level_reached;
  logic             age_valid_q;
  logic [TOD_W-1:0] age_ns_q;
  logic             age_reached;
  logic [INT_W-1:0] sticky_q;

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

  always_ff @(posedge clk) begin
    age_ns_q <= tod_ns - head_timestamp;
  end

  assign age_reached = age_valid_q && (age_ns_q >= TOD_W'(queue_age_limit));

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
