// Testbench signal bundle

interface dmp_tb_if (
    input logic clk
);

  timeunit 1ps; timeprecision 1ps;

  logic rst_n;
  logic [63:0] tod_ns;

  // Taps
  logic [7:0] tap_tvalid;
  logic [7:0][15:0] tap_tdata;
  logic [7:0][1:0] tap_tkeep;
  logic [7:0] tap_tlast;
  logic [7:0] tap_tuser;

  // Verdicts
  logic [7:0] verdict_valid;
  logic [7:0][1:0] verdict_action;
  logic [7:0][4:0] verdict_reason;
  logic [7:0] verdict_hit;
  logic [7:0][9:0] verdict_sub_id;
  logic [7:0][63:0] verdict_timestamp;
  logic ready;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Inputs driven while this counter holds n are sampled as cycle n
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface
