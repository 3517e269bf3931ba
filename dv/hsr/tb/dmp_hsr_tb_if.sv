// HSR/PRP testbench signal bundle

interface dmp_hsr_tb_if (
    input logic clk
);

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;

  logic rst_n;

  // Taps
  logic [NUM_TAPS-1:0] tap_tvalid;
  logic [NUM_TAPS-1:0][TAP_DATA_W-1:0] tap_tdata;
  logic [NUM_TAPS-1:0][TAP_KEEP_W-1:0] tap_tkeep;
  logic [NUM_TAPS-1:0] tap_tlast;
  logic [NUM_TAPS-1:0] tap_tuser;

  // Verdicts
  logic [NUM_RING-1:0] verdict_head_valid;
  logic [NUM_RING-1:0] verdict_head_forward;
  dmp_hsr_reason_e [NUM_RING-1:0] verdict_head_reason;
  logic [NUM_TAPS-1:0] verdict_end_valid;
  dmp_hsr_dest_t [NUM_TAPS-1:0] verdict_end_dest;
  dmp_hsr_edit_e [NUM_TAPS-1:0] verdict_end_edit;
  dmp_hsr_reason_e [NUM_TAPS-1:0] verdict_end_reason;
  logic [NUM_TAPS-1:0][SEQ_W-1:0] verdict_end_seq;
  logic [NUM_TAPS-1:0][LSDU_W-1:0] verdict_end_lsdu_size;
  logic ready;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Inputs driven while this counter holds n are sampled as cycle n
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface
