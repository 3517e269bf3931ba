// Transparent-clock engine top level

module dmp_tc_top
  import dmp_tc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Time of day
    input logic [TOD_W-1:0] tod_ns,

    // Receive taps
    input logic [NUM_PORTS-1:0]               rx_tvalid,
    input logic [NUM_PORTS-1:0][  DATA_W-1:0] rx_tdata,
    input logic [NUM_PORTS-1:0][  KEEP_W-1:0] rx_tkeep,
    input logic [NUM_PORTS-1:0]               rx_tlast,
    input logic [NUM_PORTS-1:0]               rx_tuser,
    input logic [NUM_PORTS-1:0][OFFSET_W-1:0] rx_offset,

    // Ingress stamps
    output logic          [NUM_PORTS-1:0] stamp_valid,
    output dmp_tc_stamp_t [NUM_PORTS-1:0] stamp,

    // Transmit streams from the switch
    input  logic             [NUM_PORTS-1:0]             tx_in_tvalid,
    input  logic             [NUM_PORTS-1:0][DATA_W-1:0] tx_in_tdata,
    input  logic             [NUM_PORTS-1:0][KEEP_W-1:0] tx_in_tkeep,
    input  logic             [NUM_PORTS-1:0]             tx_in_tlast,
    input  logic             [NUM_PORTS-1:0]             tx_in_tuser,
    input  dmp_tc_sideband_t [NUM_PORTS-1:0]             tx_in_sideband,
    output logic             [NUM_PORTS-1:0]             tx_in_tready,

    // Transmit streams to the MACs
    output logic [NUM_PORTS-1:0]               tx_out_tvalid,
    output logic [NUM_PORTS-1:0][  DATA_W-1:0] tx_out_tdata,
    output logic [NUM_PORTS-1:0][  KEEP_W-1:0] tx_out_tkeep,
    output logic [NUM_PORTS-1:0]               tx_out_tlast,
    output logic [NUM_PORTS-1:0]               tx_out_tuser,
    input  logic [NUM_PORTS-1:0]               tx_out_tready,
    input  logic [NUM_PORTS-1:0][OFFSET_W-1:0] tx_out_offset,

    // Status
    output logic ready,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq
);

  // Reset
  logic                                  core_rst_n;

  // Configuration
  dmp_tc_config_t                        regs_units_config;
  dmp_tc_port_config_t [  NUM_PORTS-1:0] regs_units_port_config;
  logic                [ APB_DATA_W-1:0] regs_step_min;
  logic                [ APB_DATA_W-1:0] regs_step_max;

  // Time steps
  logic                [    EPOCH_W-1:0] step_units_epoch_q;
  logic                                  step_regs_detected_q;

  // Capture records
  logic                [NUM_SOURCES-1:0] source_queue_valid;
  dmp_tc_record_t      [NUM_SOURCES-1:0] source_queue_record;
  logic                                  regs_queue_pop;
  logic                                  queue_regs_head_valid;
  dmp_tc_record_t                        queue_regs_head;
  logic                [    LEVEL_W-1:0] queue_regs_level;
  logic                                  queue_regs_drop;

  // Counter events
  dmp_tc_port_events_t [  NUM_PORTS-1:0] corrector_regs_events;

  // Synchronize the reset release
  dmp_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(core_rst_n)
  );

  assign ready = core_rst_n;

  // Time-step detector
  dmp_tc_step_detect u_step_detect (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .tod_ns              (tod_ns),
      .regs_step_min       (regs_step_min),
      .regs_step_max       (regs_step_max),
      .step_units_epoch_q  (step_units_epoch_q),
      .step_regs_detected_q(step_regs_detected_q)
  );

  // Receive stampers and transmit correctors
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    dmp_tc_rx_stamp #(
        .PORT(port)
    ) u_rx_stamp (
        .clk                  (clk),
        .rst_n                (core_rst_n),
        .tod_ns               (tod_ns),
        .step_units_epoch_q   (step_units_epoch_q),
        .regs_units_config    (regs_units_config),
        .regs_units_rx_latency(regs_units_port_config[port].rx_latency),
        .rx_tvalid            (rx_tvalid[port]),
        .rx_tdata             (rx_tdata[port]),
        .rx_tkeep             (rx_tkeep[port]),
        .rx_tlast             (rx_tlast[port]),
        .rx_tuser             (rx_tuser[port]),
        .rx_offset            (rx_offset[port]),
        .stamp_valid          (stamp_valid[port]),
        .stamp                (stamp[port]),
        .stamp_queue_valid    (source_queue_valid[port]),
        .stamp_queue_record   (source_queue_record[port])
    );

    dmp_tc_corrector #(
        .PORT(port)
    ) u_corrector (
        .clk                   (clk),
        .rst_n                 (core_rst_n),
        .tod_ns                (tod_ns),
        .step_units_epoch_q    (step_units_epoch_q),
        .regs_units_config     (regs_units_config),
        .regs_units_port_config(regs_units_port_config),
        .in_tvalid             (tx_in_tvalid[port]),
        .in_tdata              (tx_in_tdata[port]),
        .in_tkeep              (tx_in_tkeep[port]),
        .in_tlast              (tx_in_tlast[port]),
        .in_tuser              (tx_in_tuser[port]),
        .in_sideband           (tx_in_sideband[port]),
        .in_tready             (tx_in_tready[port]),
        .out_tvalid            (tx_out_tvalid[port]),
        .out_tdata             (tx_out_tdata[port]),
        .out_tkeep             (tx_out_tkeep[port]),
        .out_tlast             (tx_out_tlast[port]),
        .out_tuser             (tx_out_tuser[port]),
        .out_tready            (tx_out_tready[port]),
        .out_offset            (tx_out_offset[port]),
        .corrector_queue_valid (source_queue_valid[NUM_PORTS+port]),
        .corrector_queue_record(source_queue_record[NUM_PORTS+port]),
        .corrector_regs_events (corrector_regs_events[port])
    );

  end

  // Capture queue
  dmp_tc_capture_queue u_capture_queue (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .source_queue_valid   (source_queue_valid),
      .source_queue_record  (source_queue_record),
      .regs_queue_pop       (regs_queue_pop),
      .queue_regs_head_valid(queue_regs_head_valid),
      .queue_regs_head      (queue_regs_head),
      .queue_regs_level     (queue_regs_level),
      .queue_regs_drop      (queue_regs_drop)
  );

  // Registers
  dmp_tc_regs u_regs (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .irq                   (irq),
      .regs_units_config     (regs_units_config),
      .regs_units_port_config(regs_units_port_config),
      .regs_step_min         (regs_step_min),
      .regs_step_max         (regs_step_max),
      .step_units_epoch_q    (step_units_epoch_q),
      .step_regs_detected_q  (step_regs_detected_q),
      .corrector_regs_events (corrector_regs_events),
      .regs_queue_pop        (regs_queue_pop),
      .queue_regs_head_valid (queue_regs_head_valid),
      .queue_regs_head       (queue_regs_head),
      .queue_regs_level      (queue_regs_level),
      .queue_regs_drop       (queue_regs_drop)
  );

endmodule
