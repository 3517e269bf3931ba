// HSR/PRP engine shared definitions

package dmp_hsr_pkg;

  // Ports
  localparam int unsigned NUM_TAPS = 3;
  localparam int unsigned NUM_RING = 2;
  localparam int unsigned PORT_A = 0;
  localparam int unsigned PORT_B = 1;
  localparam int unsigned PORT_I = 2;
  localparam int unsigned TAP_DATA_W = 16;
  localparam int unsigned TAP_KEEP_W = 2;

  // Frame fields
  localparam int unsigned MAC_W = 48;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned LSDU_W = 12;
  localparam int unsigned PATH_W = 4;
  localparam int unsigned NET_ID_W = 3;
  localparam int unsigned LAN_ID_W = 4;
  localparam int unsigned FRAME_LEN_W = 12;
  localparam logic [15:0] TPID_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_HSR = 16'h892F;
  localparam logic [15:0] PRP_SUFFIX = 16'h88FB;
  localparam logic [LAN_ID_W-1:0] LAN_ID_A = 4'hA;
  localparam logic [LAN_ID_W-1:0] LAN_ID_B = 4'hB;
  localparam int unsigned PRP_TRAILER_OCTETS = 6;
  localparam int unsigned FCS_OCTETS = 4;

  // Duplicate table
  localparam int unsigned NUM_BUCKETS = 1024;
  localparam int unsigned BUCKET_W = 10;
  localparam int unsigned NUM_WAYS = 5;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned WAY_COUNT_W = $clog2(NUM_WAYS + 1);
  localparam int unsigned KEY_W = MAC_W + SEQ_W;
  localparam int unsigned TAG_W = KEY_W - BUCKET_W;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned STAMP_UNIT_CYCLES = 4096;
  localparam int unsigned FORGET_W = 15;
  localparam logic [FORGET_W-1:0] FORGET_TIME_RESET = 15'd7813;

  // Bucket hash: CRC-10 (x^10 + x^9 + x^5 + x^4 + x + 1) over the 54 stored
  // key bits, MSB first, zero initial remainder, XORed with SeqNr[9:0]
  localparam logic [BUCKET_W-1:0] HASH_POLY = 10'h233;

  // Slots and latency
  localparam int unsigned SLOT_PERIOD = 12;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned TAP_MIN_SPACING = 12;
  localparam int unsigned PARSE_CYCLES = 2;
  localparam int unsigned HEAD_LATENCY = 20;
  localparam int unsigned END_LATENCY = 20;
  localparam int unsigned INIT_CYCLES = 1024;

  // Register and APB widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNT_W = 32;

  // Token kinds in slot order, each on an even cycle of the period
  typedef enum logic [2:0] {
    KIND_A_HEAD = 3'd0,
    KIND_B_HEAD = 3'd1,
    KIND_A_END  = 3'd2,
    KIND_B_END  = 3'd3,
    KIND_I_END  = 3'd4,
    KIND_MAINT  = 3'd5
  } dmp_hsr_kind_e;

  typedef enum logic {
    MODE_HSR = 1'b0,
    MODE_PRP = 1'b1
  } dmp_hsr_mode_e;

  // Destination class of the DA
  typedef enum logic [1:0] {
    DA_UNICAST     = 2'd0,
    DA_MULTICAST   = 2'd1,
    DA_LINK_LOCAL  = 2'd2,
    DA_SUPERVISION = 2'd3
  } dmp_hsr_da_class_e;

  typedef enum logic [3:0] {
    REASON_ACCEPT      = 4'd0,
    REASON_DUPLICATE   = 4'd1,
    REASON_OWN         = 4'd2,
    REASON_LINK_LOCAL  = 4'd3,
    REASON_UNTAGGED    = 4'd4,
    REASON_BAD_TAG     = 4'd5,
    REASON_MAC_ERROR   = 4'd6,
    REASON_DISABLED    = 4'd7,
    REASON_NO_TRAILER  = 4'd8,
    REASON_TAGGED_IN   = 4'd9,
    REASON_FRAME_ENDED = 4'd10
  } dmp_hsr_reason_e;

  // Edit that the switch applies to the copies it sends
  typedef enum logic [1:0] {
    EDIT_NONE  = 2'd0,
    EDIT_STRIP = 2'd1,
    EDIT_ADD   = 2'd2
  } dmp_hsr_edit_e;

  // Destination mask, one bit per port
  typedef struct packed {
    logic to_i;
    logic to_b;
    logic to_a;
  } dmp_hsr_dest_t;

  // Configuration sampled with each descriptor
  typedef struct packed {
    logic          enable;
    dmp_hsr_mode_e mode;
    logic          cut_through;
  } dmp_hsr_frame_config_t;

  // Register configuration
  typedef struct packed {
    logic                enable;
    dmp_hsr_mode_e       mode;
    logic                cut_through;
    logic                fcs_present;
    logic [NET_ID_W-1:0] net_id;
    logic                untagged_deliver;
    logic [FORGET_W-1:0] forget_time;
  } dmp_hsr_config_t;

  // Head descriptor, on the beat that completes the HSR SeqNr
  typedef struct packed {
    logic [MAC_W-1:0]      sa;
    logic [SEQ_W-1:0]      seq;
    logic [BUCKET_W-1:0]   bucket;
    logic [PATH_W-1:0]     path;
    dmp_hsr_da_class_e     da_class;
    dmp_hsr_frame_config_t frame_config;
    logic                  frame_parity;
  } dmp_hsr_head_desc_t;

  // End descriptor, on tlast
  typedef struct packed {
    logic [MAC_W-1:0]      sa;
    logic [SEQ_W-1:0]      seq;
    logic [BUCKET_W-1:0]   bucket;
    logic [BUCKET_W-1:0]   sa_hash;
    logic [PATH_W-1:0]     path;
    logic [LAN_ID_W-1:0]   lan_id;
    logic [LSDU_W-1:0]     lsdu_size;
    dmp_hsr_da_class_e     da_class;
    logic                  hsr_tagged;
    logic                  tag_good;
    logic                  trailer_good;
    logic                  mac_error;
    logic                  head_sent;
    dmp_hsr_frame_config_t frame_config;
    logic                  frame_parity;
  } dmp_hsr_end_desc_t;

  // Token from the scheduler to the table
  typedef struct packed {
    logic                valid;
    dmp_hsr_kind_e       kind;
    logic [WAIT_W-1:0]   slot_wait;
    logic                head_done;
    logic                frame_ended;
    logic                host_read;
    logic [BUCKET_W-1:0] host_bucket;
    dmp_hsr_end_desc_t   desc;
  } dmp_hsr_token_t;

  // Table entry, free when no flag is set
  typedef struct packed {
    logic seen_a;
    logic seen_b;
    logic sent_a;
    logic sent_b;
    logic delivered;
    logic own;
  } dmp_hsr_flags_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    dmp_hsr_flags_t   flags;
    logic [AGE_W-1:0] age;
  } dmp_hsr_entry_t;

  localparam int unsigned ENTRY_W = $bits(dmp_hsr_entry_t);
  localparam int unsigned BUCKET_DATA_W = NUM_WAYS * ENTRY_W;

  typedef dmp_hsr_entry_t [NUM_WAYS-1:0] dmp_hsr_bucket_t;

  // Counter events of one decision. A sweep can free up to five entries seen on one LAN
  // only, so the unique events are counts.
  typedef struct packed {
    logic                   rx;
    logic                   error;
    logic                   wrong_lan;
    logic                   duplicate;
    logic                   multi;
    logic                   own_rx;
    logic [WAY_COUNT_W-1:0] unique_a;
    logic [WAY_COUNT_W-1:0] unique_b;
    logic                   live_evict;
  } dmp_hsr_events_t;

  // Table outcome of one token, to the verdict stage
  typedef struct packed {
    logic              valid;
    dmp_hsr_kind_e     kind;
    logic [WAIT_W-1:0] slot_wait;
    logic              forward;
    dmp_hsr_dest_t     dest;
    dmp_hsr_edit_e     edit;
    dmp_hsr_reason_e   reason;
    logic [SEQ_W-1:0]  seq;
    logic [LSDU_W-1:0] lsdu_size;
    dmp_hsr_events_t   events;
  } dmp_hsr_result_t;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_OPTIONS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_FORGET_TIME = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_COUNTER = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_TABLE_CMD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_CLEAR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_TABLE_DATA = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTERS = 12'h100;

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h4853_0100;

  // Counter index within REG_COUNTERS, one word each
  typedef enum logic [4:0] {
    CNT_TX_A            = 5'd0,
    CNT_TX_B            = 5'd1,
    CNT_TX_C            = 5'd2,
    CNT_RX_A            = 5'd3,
    CNT_RX_B            = 5'd4,
    CNT_RX_C            = 5'd5,
    CNT_ERRORS_A        = 5'd6,
    CNT_ERRORS_B        = 5'd7,
    CNT_ERRORS_C        = 5'd8,
    CNT_ERR_WRONG_LAN_A = 5'd9,
    CNT_ERR_WRONG_LAN_B = 5'd10,
    CNT_UNIQUE_A        = 5'd11,
    CNT_UNIQUE_B        = 5'd12,
    CNT_DUPLICATE_A     = 5'd13,
    CNT_DUPLICATE_B     = 5'd14,
    CNT_MULTI_A         = 5'd15,
    CNT_MULTI_B         = 5'd16,
    CNT_OWN_RX_A        = 5'd17,
    CNT_OWN_RX_B        = 5'd18,
    CNT_LIVE_EVICT      = 5'd19,
    CNT_OVERRUN_A       = 5'd20,
    CNT_OVERRUN_B       = 5'd21,
    CNT_OVERRUN_I       = 5'd22
  } dmp_hsr_counter_e;

  localparam int unsigned NUM_COUNTERS = 23;

  // Interrupt sources, bit positions in IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_LIVE_EVICT = 0;
  localparam int unsigned IRQ_OVERRUN = 1;
  localparam int unsigned IRQ_FLUSH_DONE = 2;
  localparam int unsigned IRQ_READ_DONE = 3;
  localparam int unsigned NUM_IRQ = 4;

  // Bucket hash of a stored key part, with SeqNr[9:0] still to be XORed in
  function automatic logic [BUCKET_W-1:0] dmp_hsr_tag_hash(input logic [TAG_W-1:0] tag);
    logic [BUCKET_W-1:0] remainder;
    remainder = '0;
    for (int bit_index = TAG_W - 1; bit_index >= 0; bit_index--) begin
      if (remainder[BUCKET_W-1] ^ tag[bit_index]) begin
        remainder = {remainder[BUCKET_W-2:0], 1'b0} ^ HASH_POLY;
      end else begin
        remainder = {remainder[BUCKET_W-2:0], 1'b0};
      end
    end
    return remainder;
  endfunction

  // Bucket of a full key
  function automatic logic [BUCKET_W-1:0] dmp_hsr_bucket(input logic [MAC_W-1:0] sa,
                                                         input logic [SEQ_W-1:0] seq);
    return dmp_hsr_tag_hash({sa, seq[SEQ_W-1:BUCKET_W]}) ^ seq[BUCKET_W-1:0];
  endfunction

endpackage
