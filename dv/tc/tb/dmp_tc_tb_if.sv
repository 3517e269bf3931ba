// Transparent-clock testbench signal bundle

interface dmp_tc_tb_if (
    input logic clk
);

  timeunit 1ps; timeprecision 1ps;

  import dmp_tc_pkg::*;
  import dmp_tc_model_pkg::*;

  logic rst_n;
  logic [TOD_W-1:0] tod_ns;

  // Receive taps and stamps
  logic [NUM_PORTS-1:0] rx_tvalid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] rx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep;
  logic [NUM_PORTS-1:0] rx_tlast;
  logic [NUM_PORTS-1:0] rx_tuser;
  logic [NUM_PORTS-1:0][OFFSET_W-1:0] rx_offset;
  logic [NUM_PORTS-1:0] stamp_valid;
  dmp_tc_stamp_t [NUM_PORTS-1:0] stamp;

  // Transmit streams
  logic [NUM_PORTS-1:0] tx_in_tvalid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] tx_in_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_in_tkeep;
  logic [NUM_PORTS-1:0] tx_in_tlast;
  logic [NUM_PORTS-1:0] tx_in_tuser;
  dmp_tc_sideband_t [NUM_PORTS-1:0] tx_in_sideband;
  logic [NUM_PORTS-1:0] tx_in_tready;
  logic [NUM_PORTS-1:0] tx_out_tvalid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] tx_out_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_out_tkeep;
  logic [NUM_PORTS-1:0] tx_out_tlast;
  logic [NUM_PORTS-1:0] tx_out_tuser;
  logic [NUM_PORTS-1:0] tx_out_tready;
  logic [NUM_PORTS-1:0][OFFSET_W-1:0] tx_out_offset;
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

  // Every port as sampled at the last rising edge
  dmp_tc_sample_t sample;

  function automatic dmp_tc_sample_t current();
    dmp_tc_sample_t now;
    now.cycle = cycle;
    now.time_ps = $realtime;
    now.rst_n = rst_n;
    now.tod_ns = tod_ns;
    now.rx_tvalid = rx_tvalid;
    now.rx_tdata = rx_tdata;
    now.rx_tkeep = rx_tkeep;
    now.rx_tlast = rx_tlast;
    now.rx_tuser = rx_tuser;
    now.rx_offset = rx_offset;
    now.stamp_valid = stamp_valid;
    now.stamp = stamp;
    now.tx_in_tvalid = tx_in_tvalid;
    now.tx_in_tdata = tx_in_tdata;
    now.tx_in_tkeep = tx_in_tkeep;
    now.tx_in_tlast = tx_in_tlast;
    now.tx_in_tuser = tx_in_tuser;
    now.tx_in_sideband = tx_in_sideband;
    now.tx_in_tready = tx_in_tready;
    now.tx_out_tvalid = tx_out_tvalid;
    now.tx_out_tdata = tx_out_tdata;
    now.tx_out_tkeep = tx_out_tkeep;
    now.tx_out_tlast = tx_out_tlast;
    now.tx_out_tuser = tx_out_tuser;
    now.tx_out_tready = tx_out_tready;
    now.tx_out_offset = tx_out_offset;
    now.ready = ready;
    now.psel = psel;
    now.penable = penable;
    now.pwrite = pwrite;
    now.paddr = paddr;
    now.pwdata = pwdata;
    now.pstrb = pstrb;
    now.prdata = prdata;
    now.pready = pready;
    now.pslverr = pslverr;
    now.irq = irq;
    return now;
  endfunction

  always @(posedge clk) sample <= current();

endinterface
