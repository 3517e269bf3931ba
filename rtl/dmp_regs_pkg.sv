// Register map of the APB block

package dmp_regs_pkg;

  import dmp_pkg::*;

  // Byte offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_THRESHOLD = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_AGE_LIMIT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTION_0 = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTION_1 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_LOCATION = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_SUB_ID = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_KEY_DA_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_KEY_DA_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_KEY_VID_APPID = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_ENTRY = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_CONFREV = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_CONFIG_FLAGS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_KEY_DA_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_KEY_DA_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_KEY_VID_APPID = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_ENTRY = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_LOCATION = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_HASH = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_CONFREV = 12'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_CONFIG_FLAGS = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_STNUM = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_SQNUM = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_STATE_FLAGS = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_DEADLINE_LO = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESULT_DEADLINE_HI = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_LEVEL = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_HEAD_INFO = 12'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_HEAD_TS_LO = 12'h108;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_HEAD_TS_HI = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_POP = 12'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_DROP_COUNT = 12'h114;
  localparam logic [APB_ADDR_W-1:0] ADDR_REASON_COUNT = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_VERDICT_COUNT = 12'h280;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_OVERRUN_COUNT = 12'h2A0;

  localparam int unsigned WORD_BYTES = APB_DATA_W / 8;
  localparam int unsigned COUNTER_INDEX_W = 5;

  // Action fields, ACTION_0 holds the first reasons and ACTION_1 the rest
  localparam int unsigned ACTION_0_REASONS = APB_DATA_W / ACTION_W;
  localparam int unsigned ACTION_1_W = (NUM_REASONS - ACTION_0_REASONS) * ACTION_W;

  // Constant and reset values
  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h444D_5001;
  localparam logic [QUEUE_LEVEL_W-1:0] QUEUE_THRESHOLD_RESET = 12'd1;
  localparam logic [APB_DATA_W-1:0] QUEUE_AGE_LIMIT_RESET = 32'd1_000_000;
  localparam logic [APB_DATA_W-1:0] ACTION_0_RESET = 32'h5540_0000;
  localparam logic [APB_DATA_W-1:0] ACTION_1_RESET = 32'h0000_0005;

  // Interrupt sources, one INT_STATUS bit each
  localparam int unsigned INT_W = 5;
  localparam int unsigned INT_QUEUE_LEVEL = 0;
  localparam int unsigned INT_QUEUE_AGE = 1;
  localparam int unsigned INT_QUEUE_OVERFLOW = 2;
  localparam int unsigned INT_CMD_DONE = 3;
  localparam int unsigned INT_TAP_OVERRUN = 4;
  localparam logic [INT_W-1:0] INT_STICKY_MASK = 5'b11100;

  // Register selected by an address
  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_INT_STATUS,
    SEL_INT_ENABLE,
    SEL_QUEUE_THRESHOLD,
    SEL_QUEUE_AGE_LIMIT,
    SEL_ACTION_0,
    SEL_ACTION_1,
    SEL_CMD,
    SEL_CMD_STATUS,
    SEL_CMD_LOCATION,
    SEL_CMD_SUB_ID,
    SEL_CMD_KEY_DA_LO,
    SEL_CMD_KEY_DA_HI,
    SEL_CMD_KEY_VID_APPID,
    SEL_CMD_ENTRY,
    SEL_CMD_CONFREV,
    SEL_CMD_CONFIG_FLAGS,
    SEL_RESULT_KEY_DA_LO,
    SEL_RESULT_KEY_DA_HI,
    SEL_RESULT_KEY_VID_APPID,
    SEL_RESULT_ENTRY,
    SEL_RESULT_LOCATION,
    SEL_RESULT_HASH,
    SEL_RESULT_CONFREV,
    SEL_RESULT_CONFIG_FLAGS,
    SEL_RESULT_STNUM,
    SEL_RESULT_SQNUM,
    SEL_RESULT_STATE_FLAGS,
    SEL_RESULT_DEADLINE_LO,
    SEL_RESULT_DEADLINE_HI,
    SEL_QUEUE_LEVEL,
    SEL_QUEUE_HEAD_INFO,
    SEL_QUEUE_HEAD_TS_LO,
    SEL_QUEUE_HEAD_TS_HI,
    SEL_QUEUE_POP,
    SEL_QUEUE_DROP_COUNT,
    SEL_REASON_COUNT,
    SEL_PORT_VERDICT_COUNT,
    SEL_PORT_OVERRUN_COUNT
  } dmp_reg_select_e;

  typedef struct packed {
    dmp_reg_select_e            select;
    logic [COUNTER_INDEX_W-1:0] index;
  } dmp_reg_decode_t;

  // Outputs of the last completed command
  typedef struct packed {
    dmp_table_result_t  table_result;
    logic [COUNT_W-1:0] conf_rev;
    logic               sim_mode;
    logic               sup_enable;
    dmp_state_t         state;
    logic               alarm_flag;
  } dmp_result_regs_t;

  // Word layouts
  typedef struct packed {
    logic [22:0] reserved_31_9;
    logic        clear_state;
    logic [3:0]  reserved_7_4;
    logic [3:0]  opcode;
  } dmp_cmd_word_t;

  typedef struct packed {
    logic [8:0]          reserved_31_23;
    logic [STASH_W-1:0]  stash_index;
    logic [2:0]          reserved_19_17;
    logic                slot;
    logic [2:0]          reserved_15_13;
    logic                way;
    logic [2:0]          reserved_11_9;
    logic [BUCKET_W-1:0] bucket;
  } dmp_location_word_t;

  typedef struct packed {
    logic                hit;
    logic [1:0]          reserved_30_29;
    logic                in_stash;
    logic [4:0]          reserved_27_23;
    logic [STASH_W-1:0]  stash_index;
    logic [2:0]          reserved_19_17;
    logic                slot;
    logic [2:0]          reserved_15_13;
    logic                way;
    logic [2:0]          reserved_11_9;
    logic [BUCKET_W-1:0] bucket;
  } dmp_result_location_word_t;

  typedef struct packed {
    logic [6:0]          reserved_31_25;
    logic [BUCKET_W-1:0] hash1;
    logic [6:0]          reserved_15_9;
    logic [BUCKET_W-1:0] hash0;
  } dmp_hash_word_t;

  typedef struct packed {
    logic             valid;
    logic [20:0]      reserved_30_10;
    logic [SUB_W-1:0] sub_id;
  } dmp_entry_word_t;

  typedef struct packed {
    logic [3:0]         reserved_31_28;
    logic [VID_W-1:0]   vid;
    logic [APPID_W-1:0] appid;
  } dmp_vid_appid_word_t;

  typedef struct packed {
    logic [29:0] reserved_31_2;
    logic        sup_enable;
    logic        sim_mode;
  } dmp_config_flags_word_t;

  typedef struct packed {
    logic [28:0] reserved_31_3;
    logic        alarm;
    logic        armed;
    logic        state_valid;
  } dmp_state_flags_word_t;

  typedef struct packed {
    logic               valid;
    logic [12:0]        reserved_30_18;
    dmp_record_source_e source;
    dmp_record_type_e   record_type;
    logic [5:0]         reserved_15_10;
    logic [SUB_W-1:0]   sub_id;
  } dmp_head_info_word_t;

  // Writable bits of each read-write register
  localparam logic [APB_DATA_W-1:0] INT_ENABLE_MASK = 32'h0000_001F;
  localparam logic [APB_DATA_W-1:0] QUEUE_THRESHOLD_MASK = 32'h0000_0FFF;
  localparam logic [APB_DATA_W-1:0] ACTION_1_MASK = 32'h0000_000F;
  localparam logic [APB_DATA_W-1:0] CMD_MASK = 32'h0000_010F;
  localparam logic [APB_DATA_W-1:0] CMD_LOCATION_MASK = 32'h0071_11FF;
  localparam logic [APB_DATA_W-1:0] CMD_SUB_ID_MASK = 32'h0000_03FF;
  localparam logic [APB_DATA_W-1:0] CMD_KEY_DA_HI_MASK = 32'h0000_FFFF;
  localparam logic [APB_DATA_W-1:0] CMD_KEY_VID_APPID_MASK = 32'h0FFF_FFFF;
  localparam logic [APB_DATA_W-1:0] CMD_ENTRY_MASK = 32'h8000_03FF;
  localparam logic [APB_DATA_W-1:0] CMD_CONFIG_FLAGS_MASK = 32'h0000_0003;

  // Merge the written byte lanes into the old word
  function automatic logic [APB_DATA_W-1:0] dmp_strobe_merge(input logic [APB_DATA_W-1:0] old_word,
                                                             input logic [APB_DATA_W-1:0] new_word,
                                                             input logic [WORD_BYTES-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_word[lane*8+:8] : old_word[lane*8+:8];
    end
    return merged;
  endfunction

  // Find the register at a byte address
  function automatic dmp_reg_decode_t dmp_reg_decode(input logic [APB_ADDR_W-1:0] address);
    dmp_reg_decode_t decode;
    logic [APB_ADDR_W-1:0] reason_offset;
    logic [APB_ADDR_W-1:0] port_verdict_offset;
    logic [APB_ADDR_W-1:0] port_overrun_offset;

    reason_offset = address - ADDR_REASON_COUNT;
    port_verdict_offset = address - ADDR_PORT_VERDICT_COUNT;
    port_overrun_offset = address - ADDR_PORT_OVERRUN_COUNT;
    decode = '{select: SEL_NONE, index: '0};

    unique case (address)
      ADDR_ID:                   decode.select = SEL_ID;
      ADDR_CTRL:                 decode.select = SEL_CTRL;
      ADDR_STATUS:               decode.select = SEL_STATUS;
      ADDR_INT_STATUS:           decode.select = SEL_INT_STATUS;
      ADDR_INT_ENABLE:           decode.select = SEL_INT_ENABLE;
      ADDR_QUEUE_THRESHOLD:      decode.select = SEL_QUEUE_THRESHOLD;
      ADDR_QUEUE_AGE_LIMIT:      decode.select = SEL_QUEUE_AGE_LIMIT;
      ADDR_ACTION_0:             decode.select = SEL_ACTION_0;
      ADDR_ACTION_1:             decode.select = SEL_ACTION_1;
      ADDR_CMD:                  decode.select = SEL_CMD;
      ADDR_CMD_STATUS:           decode.select = SEL_CMD_STATUS;
      ADDR_CMD_LOCATION:         decode.select = SEL_CMD_LOCATION;
      ADDR_CMD_SUB_ID:           decode.select = SEL_CMD_SUB_ID;
      ADDR_CMD_KEY_DA_LO:        decode.select = SEL_CMD_KEY_DA_LO;
      ADDR_CMD_KEY_DA_HI:        decode.select = SEL_CMD_KEY_DA_HI;
      ADDR_CMD_KEY_VID_APPID:    decode.select = SEL_CMD_KEY_VID_APPID;
      ADDR_CMD_ENTRY:            decode.select = SEL_CMD_ENTRY;
      ADDR_CMD_CONFREV:          decode.select = SEL_CMD_CONFREV;
      ADDR_CMD_CONFIG_FLAGS:     decode.select = SEL_CMD_CONFIG_FLAGS;
      ADDR_RESULT_KEY_DA_LO:     decode.select = SEL_RESULT_KEY_DA_LO;
      ADDR_RESULT_KEY_DA_HI:     decode.select = SEL_RESULT_KEY_DA_HI;
      ADDR_RESULT_KEY_VID_APPID: decode.select = SEL_RESULT_KEY_VID_APPID;
      ADDR_RESULT_ENTRY:         decode.select = SEL_RESULT_ENTRY;
      ADDR_RESULT_LOCATION:      decode.select = SEL_RESULT_LOCATION;
      ADDR_RESULT_HASH:          decode.select = SEL_RESULT_HASH;
      ADDR_RESULT_CONFREV:       decode.select = SEL_RESULT_CONFREV;
      ADDR_RESULT_CONFIG_FLAGS:  decode.select = SEL_RESULT_CONFIG_FLAGS;
      ADDR_RESULT_STNUM:         decode.select = SEL_RESULT_STNUM;
      ADDR_RESULT_SQNUM:         decode.select = SEL_RESULT_SQNUM;
      ADDR_RESULT_STATE_FLAGS:   decode.select = SEL_RESULT_STATE_FLAGS;
      ADDR_RESULT_DEADLINE_LO:   decode.select = SEL_RESULT_DEADLINE_LO;
      ADDR_RESULT_DEADLINE_HI:   decode.select = SEL_RESULT_DEADLINE_HI;
      ADDR_QUEUE_LEVEL:          decode.select = SEL_QUEUE_LEVEL;
      ADDR_QUEUE_HEAD_INFO:      decode.select = SEL_QUEUE_HEAD_INFO;
      ADDR_QUEUE_HEAD_TS_LO:     decode.select = SEL_QUEUE_HEAD_TS_LO;
      ADDR_QUEUE_HEAD_TS_HI:     decode.select = SEL_QUEUE_HEAD_TS_HI;
      ADDR_QUEUE_POP:            decode.select = SEL_QUEUE_POP;
      ADDR_QUEUE_DROP_COUNT:     decode.select = SEL_QUEUE_DROP_COUNT;
      default: begin
        // Counter arrays, word-aligned offsets only
        if (address[1:0] != 2'b00) begin
          decode.select = SEL_NONE;
        end else if (reason_offset < APB_ADDR_W'(WORD_BYTES * NUM_REASONS)) begin
          decode.select = SEL_REASON_COUNT;
          decode.index  = reason_offset[2+:COUNTER_INDEX_W];
        end else if (port_verdict_offset < APB_ADDR_W'(WORD_BYTES * NUM_PORTS)) begin
          decode.select = SEL_PORT_VERDICT_COUNT;
          decode.index  = port_verdict_offset[2+:COUNTER_INDEX_W];
        end else if (port_overrun_offset < APB_ADDR_W'(WORD_BYTES * NUM_PORTS)) begin
          decode.select = SEL_PORT_OVERRUN_COUNT;
          decode.index  = port_overrun_offset[2+:COUNTER_INDEX_W];
        end
      end
    endcase
    return decode;
  endfunction

endpackage
