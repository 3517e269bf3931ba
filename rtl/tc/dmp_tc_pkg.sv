// Transparent-clock engine shared definitions

package dmp_tc_pkg;

  // Ports and streams
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned SOURCE_PORT_W = 4;
  localparam logic [SOURCE_PORT_W-1:0] HOST_PORT = 4'd8;
  localparam int unsigned DATA_W = 16;
  localparam int unsigned KEEP_W = 2;

  // Time formats in correctionField units (2^-16 ns)
  localparam int unsigned FRACTION_W = 16;
  localparam int unsigned STAMP_TIME_W = 48;
  localparam int unsigned WIRE_TIME_W = 64;
  localparam int unsigned OFFSET_W = 20;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned TOD_W = 64;
  localparam int unsigned LATENCY_W = 32;
  localparam int unsigned RESIDENCE_W = 31;
  localparam int unsigned CORRECTION_W = 64;
  localparam logic [CORRECTION_W-1:0] CORRECTION_SATURATED = 64'h7FFF_FFFF_FFFF_FFFF;

  // Fixed latencies and the MAC contract
  localparam int unsigned STAMP_LATENCY = 2;
  localparam int unsigned DELAY_CYCLES = 7;
  localparam int unsigned DELAY_LINE_BEATS = 8;
  localparam int unsigned TX_OFFSET_DELAY = 3;
  localparam int unsigned MAX_FRAME_GAP = 7;
  localparam int unsigned ARM_IDLE_CYCLES = 8;

  // Frame fields
  localparam logic [15:0] TPID_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_HSR = 16'h892F;
  localparam logic [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam logic [3:0] PTP_VERSION = 4'd2;
  localparam int unsigned MESSAGE_TYPE_W = 4;
  localparam int unsigned DOMAIN_W = 8;
  localparam int unsigned SEQUENCE_ID_W = 16;
  localparam int unsigned HOST_TAG_W = 8;
  localparam int unsigned FCS_OCTETS = 4;
  localparam int unsigned MESSAGE_CLASS_MASK_W = 4;

  // Event message types
  localparam logic [MESSAGE_TYPE_W-1:0] MSG_SYNC = 4'h0;
  localparam logic [MESSAGE_TYPE_W-1:0] MSG_DELAY_REQ = 4'h1;
  localparam logic [MESSAGE_TYPE_W-1:0] MSG_PDELAY_REQ = 4'h2;
  localparam logic [MESSAGE_TYPE_W-1:0] MSG_PDELAY_RESP = 4'h3;

  // Capture queue
  localparam int unsigned NUM_SOURCES = 2 * NUM_PORTS;
  localparam int unsigned SOURCE_W = 4;
  localparam int unsigned CAPTURE_DEPTH = 1024;
  localparam int unsigned LEVEL_W = 11;

  // Register and APB widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNT_W = 32;

  // Message class seen by a parser
  typedef enum logic [1:0] {
    CLASS_OTHER   = 2'd0,
    CLASS_EVENT   = 2'd1,
    CLASS_GENERAL = 2'd2
  } dmp_tc_class_e;

  typedef enum logic {
    MODE_E2E = 1'b0,
    MODE_P2P = 1'b1
  } dmp_tc_mode_e;

  typedef enum logic {
    DIRECTION_RX = 1'b0,
    DIRECTION_TX = 1'b1
  } dmp_tc_direction_e;

  // Ingress stamp, one for every receive tlast
  typedef struct packed {
    logic                      valid;
    logic [EPOCH_W-1:0]        epoch;
    logic [STAMP_TIME_W-1:0]   ingress_time;
    dmp_tc_class_e             msg_class;
    logic [MESSAGE_TYPE_W-1:0] message_type;
  } dmp_tc_stamp_t;

  // Transmit sideband, significant on the first beat of a frame
  typedef struct packed {
    logic                     start;
    logic [SOURCE_PORT_W-1:0] ingress_port;
    logic                     stamp_valid;
    logic [EPOCH_W-1:0]       epoch;
    logic [STAMP_TIME_W-1:0]  ingress_time;
    logic                     one_step;
    logic                     capture;
    logic [HOST_TAG_W-1:0]    host_tag;
  } dmp_tc_sideband_t;

  // Capture record, 104 bits
  typedef struct packed {
    dmp_tc_direction_e         direction;
    logic [PORT_W-1:0]         port;
    logic [MESSAGE_TYPE_W-1:0] message_type;
    logic [DOMAIN_W-1:0]       domain;
    logic [SEQUENCE_ID_W-1:0]  sequence_id;
    logic [HOST_TAG_W-1:0]     host_tag;
    logic [WIRE_TIME_W-1:0]    wire_time;
  } dmp_tc_record_t;

  // Engine-wide configuration
  typedef struct packed {
    logic                            enable;
    dmp_tc_mode_e                    mode;
    logic                            fcs_present;
    logic                            domain_filter;
    logic [DOMAIN_W-1:0]             domain;
    logic [RESIDENCE_W-1:0]          max_residence;
    logic [MESSAGE_CLASS_MASK_W-1:0] rx_capture_mask;
  } dmp_tc_config_t;

  // Per-port configuration
  typedef struct packed {
    logic [LATENCY_W-1:0] rx_latency;
    logic [LATENCY_W-1:0] tx_latency;
    logic [LATENCY_W-1:0] link_delay;
  } dmp_tc_port_config_t;

  // Per-frame counter events of one corrector
  typedef struct packed {
    logic corrected;
    logic unchanged;
    logic saturated;
    logic reset_drop;
    logic damaged;
  } dmp_tc_port_events_t;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_DOMAIN = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_MAX_RESIDENCE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_TOD_STEP_MIN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_TOD_STEP_MAX = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_TOD_STEP_COUNT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_TOD_EPOCH = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_RX_CAPTURE_MASK = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_INT_MASK = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_LEVEL = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_THRESHOLD = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_DROP_COUNT = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_COMMAND = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_WORD0 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_WORD1 = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_WORD2 = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_WORD3 = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_STRIDE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_RX_LATENCY = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_TX_LATENCY = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_LINK_DELAY = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_CNT_CORRECTED = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_CNT_UNCHANGED = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_CNT_SATURATED = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_CNT_RESET_DROP = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_CNT_DAMAGED = 12'h020;

  // Register reset values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5443_0100;
  localparam logic [RESIDENCE_W-1:0] MAX_RESIDENCE_RESET = 31'd10_000_000;
  localparam logic [APB_DATA_W-1:0] TOD_STEP_MIN_RESET = 32'd10;
  localparam logic [APB_DATA_W-1:0] TOD_STEP_MAX_RESET = 32'd15;
  localparam logic [MESSAGE_CLASS_MASK_W-1:0] RX_CAPTURE_MASK_RESET = 4'hC;
  localparam logic [LEVEL_W-1:0] CAPTURE_THRESHOLD_RESET = 11'd1;

  // Interrupt status bits
  localparam int unsigned INT_CAPTURE_LEVEL = 0;
  localparam int unsigned INT_CAPTURE_DROP = 1;
  localparam int unsigned INT_SATURATED = 2;
  localparam int unsigned INT_TOD_STEP = 3;
  localparam int unsigned INT_RESET_DROP = 4;
  localparam int unsigned INT_DAMAGED = 5;
  localparam int unsigned INT_W = 6;

  // Command bits
  localparam int unsigned COMMAND_CLEAR_COUNTERS = 0;
  localparam int unsigned COMMAND_CAPTURE_POP = 1;

endpackage
