// Engine reset port checker

module dmp_tc_reset_port_checker
  import dmp_tc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ready,
    input logic [NUM_PORTS-1:0] tx_in_tready,
    input logic [NUM_PORTS-1:0] tx_out_tvalid,
    input logic [NUM_PORTS-1:0] stamp_valid,
    input logic                 psel,
    input logic                 penable,
    input logic                 pready,
    input logic                 irq
);

  localparam int unsigned SYNC_CYCLES = 2;

  logic [1:0] high_count_q;
  logic       ready_expect;
  logic       first_cycle;

  // Count the cycles since the reset pin was released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_count_q <= '0;
    end else if (high_count_q != 2'(SYNC_CYCLES + 1)) begin
      high_count_q <= high_count_q + 1'b1;
    end
  end

  assign ready_expect = rst_n && high_count_q >= 2'(SYNC_CYCLES);
  assign first_cycle  = rst_n && high_count_q == 2'(SYNC_CYCLES);

  // Hold the reset checks until the first reset edge, because flops start random in simulation
  bit reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  ready_after_two_cycles :
  assert property (@(posedge clk) reset_seen_q |-> ready == ready_expect)
  else $error("ready %0d, expected %0d", ready, ready_expect);

  quiet_until_ready :
  assert property (@(posedge clk)
      reset_seen_q && !ready_expect |-> tx_in_tready == '0 && tx_out_tvalid == '0 && stamp_valid == '0
      && !pready && !irq)
  else
    $error(
        "output active before ready: tready %b tvalid %b stamps %b pready %0d irq %0d",
        tx_in_tready,
        tx_out_tvalid,
        stamp_valid,
        pready,
        irq
    );

  ready_to_take_in_first_cycle :
  assert property (@(posedge clk) first_cycle |-> tx_in_tready == '1)
  else $error("tx_in_tready %b in the first cycle after reset", tx_in_tready);

  access_in_first_cycle :
  assert property (@(posedge clk) first_cycle && psel && penable |-> pready)
  else $error("no APB completion in the first cycle after reset");

endmodule

bind dmp_tc_top dmp_tc_reset_port_checker u_reset_port_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ready        (ready),
    .tx_in_tready (tx_in_tready),
    .tx_out_tvalid(tx_out_tvalid),
    .stamp_valid  (stamp_valid),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .irq          (irq)
);
