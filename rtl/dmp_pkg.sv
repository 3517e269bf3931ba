// Durant-MAP shared definitions

package dmp_pkg;

  // Block sizes
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned NUM_SUBS = 1024;
  localparam int unsigned SUB_W = 10;
  localparam int unsigned NUM_BUCKETS = 512;
  localparam int unsigned BUCKET_W = 9;
  localparam int unsigned NUM_WAYS = 2;
  localparam int unsigned ENTRIES_PER_BUCKET = 2;
  localparam int unsigned STASH_DEPTH = 8;
  localparam int unsigned STASH_W = 3;
  localparam int unsigned QUEUE_DEPTH = 2048;
  localparam int unsigned QUEUE_LEVEL_W = 12;

  // Slots and latency
  localparam int unsigned SLOT_PERIOD = 9;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned HOST_SLOT = 8;
  localparam int unsigned TAP_MIN_SPACING = 9;
  localparam int unsigned PARSE_CYCLES = 3;
  localparam int unsigned SCHEDULE_CYCLES = 1;
  localparam int unsigned VERDICT_LATENCY = 23;
  localparam int unsigned INIT_CYCLES = 1024;

  // Tap and time widths
  localparam int unsigned TAP_DATA_W = 16;
  localparam int unsigned TAP_KEEP_W = 2;
  localparam int unsigned TOD_W = 64;
  localparam int unsigned FRAME_LEN_W = 16;

  // Frame fields
  localparam int unsigned MAC_W = 48;
  localparam int unsigned VID_W = 12;
  localparam int unsigned APPID_W = 16;
  localparam int unsigned KEY_W = MAC_W + VID_W + APPID_W;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned TAL_MS_W = 32;
  localparam int unsigned TAL_NS_W = 52;

  // Supervision time base: deadlines are held in 256 ns units, bits 53:8 of the time of day
  localparam int unsigned DEADLINE_SHIFT = 8;
  localparam int unsigned DEADLINE_W = 46;
  localparam int unsigned GRACE_UNITS = 2;
  localparam int unsigned LATE_UNITS = 1;

  // Hash functions over the 76-bit key, MSB first, zero initial remainder
  localparam logic [BUCKET_W-1:0] HASH0_POLY = 9'h011;
  localparam logic [BUCKET_W-1:0] HASH1_POLY = 9'h02D;

  // Ethernet and GOOSE constants
  localparam logic [15:0] TPID_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_GOOSE = 16'h88B8;
  localparam int unsigned GOOSE_HEADER_OCTETS = 8;

  // Register and APB widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Verdict reasons
  localparam int unsigned REASON_W = 5;

  typedef enum logic [REASON_W-1:0] {
    REASON_INITIAL            = 5'd0,
    REASON_NEW_EVENT          = 5'd1,
    REASON_RETRANSMISSION     = 5'd2,
    REASON_DUPLICATE          = 5'd3,
    REASON_STALE              = 5'd4,
    REASON_MISSED             = 5'd5,
    REASON_SIMULATION         = 5'd6,
    REASON_CONFREV            = 5'd7,
    REASON_NDSCOM             = 5'd8,
    REASON_UNMATCHED          = 5'd9,
    REASON_NON_GOOSE          = 5'd10,
    REASON_MAC_ERROR          = 5'd11,
    REASON_BAD_LENGTH         = 5'd12,
    REASON_UNSUPPORTED_LENGTH = 5'd13,
    REASON_BAD_VALUE          = 5'd14,
    REASON_MISSING_FIELD      = 5'd15,
    REASON_UNKNOWN_FIELD      = 5'd16,
    REASON_TRUNCATED          = 5'd17
  } dmp_reason_e;

  localparam int unsigned NUM_REASONS = 18;

  // Verdict actions
  localparam int unsigned ACTION_W = 2;

  typedef enum logic [ACTION_W-1:0] {
    ACTION_FORWARD  = 2'd0,
    ACTION_DROP     = 2'd1,
    ACTION_COPY     = 2'd2,
    ACTION_RESERVED = 2'd3
  } dmp_action_e;

  // Host table commands
  typedef enum logic [3:0] {
    CMD_NOP          = 4'd0,
    CMD_ENTRY_WRITE  = 4'd1,
    CMD_ENTRY_READ   = 4'd2,
    CMD_STASH_WRITE  = 4'd3,
    CMD_STASH_READ   = 4'd4,
    CMD_LOOKUP       = 4'd5,
    CMD_CONFIG_WRITE = 4'd6,
    CMD_CONFIG_READ  = 4'd7,
    CMD_STATE_READ   = 4'd8,
    CMD_STATE_RESET  = 4'd9
  } dmp_cmd_e;

  // Event record types
  typedef enum logic {
    RECORD_ALARM = 1'b0,
    RECORD_CLEAR = 1'b1
  } dmp_record_type_e;

  typedef enum logic {
    SOURCE_SWEEPER = 1'b0,
    SOURCE_FRAME   = 1'b1
  } dmp_record_source_e;

  // Match key
  typedef struct packed {
    logic [MAC_W-1:0]   dst_mac;
    logic [VID_W-1:0]   vid;
    logic [APPID_W-1:0] appid;
  } dmp_key_t;

  // Hash table entry, two per bucket
  typedef struct packed {
    logic             valid;
    dmp_key_t         key;
    logic [SUB_W-1:0] sub_id;
  } dmp_entry_t;

  localparam int unsigned ENTRY_W = $bits(dmp_entry_t);
  localparam int unsigned BUCKET_DATA_W = ENTRY_W * ENTRIES_PER_BUCKET;

  // Subscription config word
  typedef struct packed {
    logic [COUNT_W-1:0] conf_rev;
    logic               sim_mode;
    logic               sup_enable;
    logic [5:0]         reserved;
  } dmp_config_t;

  localparam int unsigned CONFIG_W = $bits(dmp_config_t);

  // Subscription state word
  typedef struct packed {
    logic [COUNT_W-1:0]    st_num;
    logic [COUNT_W-1:0]    sq_num;
    logic                  state_valid;
    logic                  armed;
    logic [DEADLINE_W-1:0] deadline;
  } dmp_state_t;

  localparam int unsigned STATE_W = $bits(dmp_state_t);

  // Supervision deadline word
  typedef struct packed {
    logic                  sup_enable;
    logic                  armed;
    logic [DEADLINE_W-1:0] deadline;
  } dmp_deadline_t;

  localparam int unsigned DEADLINE_WORD_W = $bits(dmp_deadline_t);

  // Frame descriptor from a parser, valid PARSE_CYCLES after tlast
  typedef struct packed {
    logic [TOD_W-1:0]    timestamp;
    logic                goose_ok;
    dmp_reason_e         parse_reason;
    dmp_key_t            key;
    logic [BUCKET_W-1:0] hash0;
    logic [BUCKET_W-1:0] hash1;
    logic [COUNT_W-1:0]  st_num;
    logic [COUNT_W-1:0]  sq_num;
    logic [COUNT_W-1:0]  conf_rev;
    logic                simulation;
    logic                nds_com;
    logic [TAL_NS_W-1:0] tal_ns;
  } dmp_desc_t;

  // Host command staged by the register block
  typedef struct packed {
    dmp_cmd_e            opcode;
    logic                way;
    logic [BUCKET_W-1:0] bucket;
    logic                slot;
    logic [STASH_W-1:0]  stash_index;
    dmp_entry_t          entry;
    logic [SUB_W-1:0]    sub_id;
    dmp_config_t         config_word;
    logic                clear_state;
  } dmp_host_cmd_t;

  // Token entering the shared pipeline at S0
  typedef struct packed {
    logic              valid;
    logic              host;
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot_wait;
    dmp_desc_t         desc;
    dmp_host_cmd_t     cmd;
  } dmp_token_t;

  // Match table outcome of a host command
  typedef struct packed {
    dmp_entry_t          entry;
    logic                hit;
    logic                in_stash;
    logic                way;
    logic [BUCKET_W-1:0] bucket;
    logic                slot;
    logic [STASH_W-1:0]  stash_index;
    logic [BUCKET_W-1:0] hash0;
    logic [BUCKET_W-1:0] hash1;
  } dmp_table_result_t;

  // Token leaving the match table into S3
  typedef struct packed {
    dmp_token_t        token;
    logic              hit;
    logic [SUB_W-1:0]  sub_id;
    dmp_table_result_t table_result;
  } dmp_match_token_t;

  // Completed host command returned to the register block
  typedef struct packed {
    dmp_cmd_e          opcode;
    dmp_table_result_t table_result;
    dmp_config_t       config_word;
    dmp_state_t        state;
    logic              alarm_flag;
  } dmp_host_result_t;

  // Per-frame result handed to the verdict stage
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot_wait;
    dmp_reason_e       reason;
    logic              hit;
    logic [SUB_W-1:0]  sub_id;
    logic [TOD_W-1:0]  timestamp;
  } dmp_frame_result_t;

  // Supervision update decided at S5
  typedef struct packed {
    logic             write_deadline;
    dmp_deadline_t    deadline_word;
    logic             flag_clear;
    logic             record_alarm;
    logic             record_clear;
    logic [SUB_W-1:0] sub_id;
  } dmp_sup_update_t;

  // Event queue record
  typedef struct packed {
    logic [TOD_W-1:0]   timestamp;
    dmp_record_type_e   record_type;
    dmp_record_source_e source;
    logic [3:0]         reserved;
    logic [SUB_W-1:0]   sub_id;
  } dmp_record_t;

  localparam int unsigned RECORD_W = $bits(dmp_record_t);
  localparam int unsigned RECORDS_PER_CYCLE = 3;

  // Record positions within one cycle
  localparam int unsigned RECORD_SWEEPER_ALARM = 0;
  localparam int unsigned RECORD_TOKEN_ALARM = 1;
  localparam int unsigned RECORD_TOKEN_CLEAR = 2;

  // Bucket index hash, a CRC over the key
  function automatic logic [BUCKET_W-1:0] dmp_hash(input dmp_key_t key,
                                                   input logic [BUCKET_W-1:0] poly);
    logic [BUCKET_W-1:0] remainder;
    logic feedback;
    remainder = '0;
    for (int bit_index = KEY_W - 1; bit_index >= 0; bit_index--) begin
      feedback  = remainder[BUCKET_W-1] ^ key[bit_index];
      remainder = {remainder[BUCKET_W-2:0], 1'b0} ^ (feedback ? poly : '0);
    end
    return remainder;
  endfunction

  function automatic logic [BUCKET_W-1:0] dmp_hash0(input dmp_key_t key);
    return dmp_hash(key, HASH0_POLY);
  endfunction

  function automatic logic [BUCKET_W-1:0] dmp_hash1(input dmp_key_t key);
    return dmp_hash(key, HASH1_POLY);
  endfunction

  // Sequence distance with the wrap that skips zero
  function automatic logic [COUNT_W-1:0] dmp_seq_distance(input logic [COUNT_W-1:0] received,
                                                          input logic [COUNT_W-1:0] stored);
    return received - stored - {{(COUNT_W - 1) {1'b0}}, (received < stored)};
  endfunction

endpackage
