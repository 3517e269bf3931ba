// Durant-MAP reference model

package dmp_ref_model_pkg;

  timeunit 1ps; timeprecision 1ps;

  // Sizes and timing
  localparam int NUM_PORTS = 8;
  localparam int SLOT_PERIOD = 9;
  localparam int HOST_SLOT = 8;
  localparam int VERDICT_LATENCY = 23;
  localparam int TLAST_TO_S0 = 4;
  localparam int ACCESS_TO_S0 = 2;
  localparam int S0_TO_S5 = 5;
  localparam int TAP_RULE_CYCLES = 9;
  localparam int NUM_SUBS = 1024;
  localparam int NUM_BUCKETS = 512;
  localparam int STASH_ENTRIES = 8;
  localparam int QUEUE_RECORDS = 2048;
  localparam int SWEEP_DELAY = 2;
  localparam int GRACE_UNITS = 2;
  localparam int LATE_UNITS = 1;
  localparam int CMD_MAX_CYCLES = 24;
  localparam int QUEUE_DECIDE_CYCLES = 4;
  localparam int QUEUE_DROP_COUNT_CYCLES = 5;
  localparam int QUEUE_VISIBLE_CYCLES = 6;
  localparam int RESET_SYNC_CYCLES = 2;
  localparam int INIT_CYCLES = 1024;
  localparam int MAX_FRAME_OCTETS = 65535;
  localparam longint unsigned NS_PER_MS = 64'd1000000;
  localparam longint unsigned GRACE_NS = 64'd512;

  // Reason codes
  localparam int REASON_INITIAL = 0;
  localparam int REASON_NEW_EVENT = 1;
  localparam int REASON_RETRANSMISSION = 2;
  localparam int REASON_DUPLICATE = 3;
  localparam int REASON_STALE = 4;
  localparam int REASON_MISSED = 5;
  localparam int REASON_SIMULATION = 6;
  localparam int REASON_CONFREV = 7;
  localparam int REASON_NDSCOM = 8;
  localparam int REASON_UNMATCHED = 9;
  localparam int REASON_NON_GOOSE = 10;
  localparam int REASON_MAC_ERROR = 11;
  localparam int REASON_BAD_LENGTH = 12;
  localparam int REASON_UNSUPPORTED_LENGTH = 13;
  localparam int REASON_BAD_VALUE = 14;
  localparam int REASON_MISSING_FIELD = 15;
  localparam int REASON_UNKNOWN_FIELD = 16;
  localparam int REASON_TRUNCATED = 17;
  localparam int NUM_REASONS = 18;
  localparam int PARSE_OK = -1;

  // Register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_INT_STATUS = 12'h00C;
  localparam bit [11:0] REG_INT_ENABLE = 12'h010;
  localparam bit [11:0] REG_QUEUE_THRESHOLD = 12'h014;
  localparam bit [11:0] REG_QUEUE_AGE_LIMIT = 12'h018;
  localparam bit [11:0] REG_ACTION_0 = 12'h020;
  localparam bit [11:0] REG_ACTION_1 = 12'h024;
  localparam bit [11:0] REG_CMD = 12'h040;
  localparam bit [11:0] REG_CMD_STATUS = 12'h044;
  localparam bit [11:0] REG_CMD_LOCATION = 12'h048;
  localparam bit [11:0] REG_CMD_SUB_ID = 12'h04C;
  localparam bit [11:0] REG_CMD_KEY_DA_LO = 12'h050;
  localparam bit [11:0] REG_CMD_KEY_DA_HI = 12'h054;
  localparam bit [11:0] REG_CMD_KEY_VID_APPID = 12'h058;
  localparam bit [11:0] REG_CMD_ENTRY = 12'h05C;
  localparam bit [11:0] REG_CMD_CONFREV = 12'h060;
  localparam bit [11:0] REG_CMD_CONFIG_FLAGS = 12'h064;
  localparam bit [11:0] REG_RESULT_KEY_DA_LO = 12'h080;
  localparam bit [11:0] REG_RESULT_KEY_DA_HI = 12'h084;
  localparam bit [11:0] REG_RESULT_KEY_VID_APPID = 12'h088;
  localparam bit [11:0] REG_RESULT_ENTRY = 12'h08C;
  localparam bit [11:0] REG_RESULT_LOCATION = 12'h090;
  localparam bit [11:0] REG_RESULT_HASH = 12'h094;
  localparam bit [11:0] REG_RESULT_CONFREV = 12'h098;
  localparam bit [11:0] REG_RESULT_CONFIG_FLAGS = 12'h09C;
  localparam bit [11:0] REG_RESULT_STNUM = 12'h0A0;
  localparam bit [11:0] REG_RESULT_SQNUM = 12'h0A4;
  localparam bit [11:0] REG_RESULT_STATE_FLAGS = 12'h0A8;
  localparam bit [11:0] REG_RESULT_DEADLINE_LO = 12'h0AC;
  localparam bit [11:0] REG_RESULT_DEADLINE_HI = 12'h0B0;
  localparam bit [11:0] REG_QUEUE_LEVEL = 12'h100;
  localparam bit [11:0] REG_QUEUE_HEAD_INFO = 12'h104;
  localparam bit [11:0] REG_QUEUE_HEAD_TS_LO = 12'h108;
  localparam bit [11:0] REG_QUEUE_HEAD_TS_HI = 12'h10C;
  localparam bit [11:0] REG_QUEUE_POP = 12'h110;
  localparam bit [11:0] REG_QUEUE_DROP_COUNT = 12'h114;
  localparam bit [11:0] REG_REASON_COUNT = 12'h200;
  localparam bit [11:0] REG_PORT_VERDICT_COUNT = 12'h280;
  localparam bit [11:0] REG_PORT_OVERRUN_COUNT = 12'h2A0;

  localparam bit [31:0] ID_VALUE = 32'h444D_5001;
  localparam bit [31:0] ACTION_0_RESET = 32'h5540_0000;
  localparam bit [31:0] ACTION_1_RESET = 32'h0000_0005;
  localparam bit [31:0] QUEUE_THRESHOLD_RESET = 32'h0000_0001;
  localparam bit [31:0] QUEUE_AGE_LIMIT_RESET = 32'h000F_4240;

  // Command opcodes
  localparam int OP_ENTRY_WRITE = 1;
  localparam int OP_ENTRY_READ = 2;
  localparam int OP_STASH_WRITE = 3;
  localparam int OP_STASH_READ = 4;
  localparam int OP_LOOKUP = 5;
  localparam int OP_CONFIG_WRITE = 6;
  localparam int OP_CONFIG_READ = 7;
  localparam int OP_STATE_READ = 8;
  localparam int OP_STATE_RESET = 9;

  // Interrupt status bits
  localparam int INT_QUEUE_LEVEL = 0;
  localparam int INT_QUEUE_AGE = 1;
  localparam int INT_QUEUE_OVERFLOW = 2;
  localparam int INT_CMD_DONE = 3;
  localparam int INT_TAP_OVERRUN = 4;

  // Record fields
  localparam bit RECORD_ALARM = 1'b0;
  localparam bit RECORD_CLEAR = 1'b1;
  localparam bit SOURCE_SWEEPER = 1'b0;
  localparam bit SOURCE_FRAME = 1'b1;

  typedef bit [75:0] key_t;

  // Parsed frame
  typedef struct {
    int reason;
    bit [47:0] da;
    bit [11:0] vid;
    bit [15:0] appid;
    bit [31:0] tal;
    bit [31:0] st_num;
    bit [31:0] sq_num;
    bit [31:0] conf_rev;
    bit simulation;
    bit ndscom;
  } frame_fields_t;

  // Table entry
  typedef struct {
    bit valid;
    bit payload_known;
    key_t key;
    bit [9:0] sub_id;
  } entry_t;

  // Per-subscription config and state
  typedef struct {
    bit known;
    bit [31:0] conf_rev;
    bit sim_mode;
    bit sup_enable;
  } sub_config_t;

  typedef struct {
    bit [31:0] st_num;
    bit [31:0] sq_num;
    bit state_valid;
    bit armed;
    bit alarm;
    bit [45:0] deadline;
    bit sup_stored;
    longint unsigned lapse_ns;
    longint armed_cycle;
  } sub_state_t;

  // Expected verdict of one accepted frame
  typedef struct {
    int id;
    int port;
    longint t0;
    longint s5;
    longint unsigned timestamp;
    bit resolved;
    int reason;
    bit hit;
    bit [9:0] sub_id;
    bit [1:0] action;
    frame_fields_t fields;
  } verdict_t;

  // Queue record
  typedef struct {
    bit kind;
    bit source;
    bit [9:0] sub_id;
    longint unsigned timestamp;
    longint raised;
    bit decided;
    bit dropped;
    longint unsigned lapse_ns;
    bit time_stepped;
  } record_t;

  // Pipeline token
  typedef struct {
    bit is_command;
    int port;
    longint s0;
    int verdict_id;
    frame_fields_t fields;
    longint unsigned timestamp;
    int opcode;
    bit clear_state;
    longint access_cycle;
  } token_t;

  // One cycle of the block's inputs and outputs
  typedef struct {
    bit rst_n;
    bit ready;
    longint unsigned tod_ns;
    bit [7:0] tap_tvalid;
    bit [7:0][15:0] tap_tdata;
    bit [7:0][1:0] tap_tkeep;
    bit [7:0] tap_tlast;
    bit [7:0] tap_tuser;
    bit psel;
    bit penable;
    bit pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;
    bit [31:0] prdata;
    bit pready;
    bit pslverr;
    bit irq;
    bit [7:0] verdict_valid;
    bit [7:0][1:0] verdict_action;
    bit [7:0][4:0] verdict_reason;
    bit [7:0] verdict_hit;
    bit [7:0][9:0] verdict_sub_id;
    bit [7:0][63:0] verdict_timestamp;
  } observation_t;

  // Names for messages
  function automatic string reason_name(int reason);
    case (reason)
      REASON_INITIAL: return "INITIAL";
      REASON_NEW_EVENT: return "NEW_EVENT";
      REASON_RETRANSMISSION: return "RETRANSMISSION";
      REASON_DUPLICATE: return "DUPLICATE";
      REASON_STALE: return "STALE";
      REASON_MISSED: return "MISSED";
      REASON_SIMULATION: return "SIMULATION";
      REASON_CONFREV: return "CONFREV";
      REASON_NDSCOM: return "NDSCOM";
      REASON_UNMATCHED: return "UNMATCHED";
      REASON_NON_GOOSE: return "NON_GOOSE";
      REASON_MAC_ERROR: return "MAC_ERROR";
      REASON_BAD_LENGTH: return "BAD_LENGTH";
      REASON_UNSUPPORTED_LENGTH: return "UNSUPPORTED_LENGTH";
      REASON_BAD_VALUE: return "BAD_VALUE";
      REASON_MISSING_FIELD: return "MISSING_FIELD";
      REASON_UNKNOWN_FIELD: return "UNKNOWN_FIELD";
      REASON_TRUNCATED: return "TRUNCATED";
      PARSE_OK: return "OK";
      default: return $sformatf("reason%0d", reason);
    endcase
  endfunction

  // Key and hashes
  function automatic key_t make_key(bit [47:0] da, bit [11:0] vid, bit [15:0] appid);
    return {da, vid, appid};
  endfunction

  function automatic bit [8:0] crc9(key_t key, bit [8:0] poly);
    bit [8:0] remainder = '0;
    bit feedback;
    for (int k = 75; k >= 0; k--) begin
      feedback  = remainder[8] ^ key[k];
      remainder = {remainder[7:0], 1'b0} ^ (feedback ? poly : 9'h000);
    end
    return remainder;
  endfunction

  function automatic bit [8:0] hash0(key_t key);
    return crc9(key, 9'h011);
  endfunction

  function automatic bit [8:0] hash1(key_t key);
    return crc9(key, 9'h02D);
  endfunction

  // Sequence distance with the wrap from 0xFFFFFFFF to 1
  function automatic bit [31:0] seq_distance(bit [31:0] stored, bit [31:0] received);
    return received - stored - ((received < stored) ? 32'd1 : 32'd0);
  endfunction

  function automatic bit seq_ahead(bit [31:0] distance);
    return distance != 0 && distance < 32'h8000_0000;
  endfunction

  // Deadline in 256 ns units
  function automatic bit [45:0] deadline_units(longint unsigned timestamp, bit [31:0] tal_ms);
    longint unsigned sum;
    longint unsigned unit_count;
    sum = timestamp + longint'(tal_ms) * NS_PER_MS;
    unit_count = (sum >> 8) + ((sum[7:0] != 0) ? 64'd1 : 64'd0);
    return unit_count[45:0];
  endfunction

  function automatic bit units_at_least(bit [45:0] x, bit [45:0] y);
    bit [45:0] difference = x - y;
    return difference[45] == 1'b0;
  endfunction

  function automatic bit [45:0] now_units(longint unsigned tod);
    return tod[53:8];
  endfunction

  // Field table of the goosePdu
  function automatic int field_index(byte unsigned tag);
    if (tag >= 8'h80 && tag <= 8'h8A) return int'(tag) - 8'h80;
    if (tag == 8'hAB) return 11;
    return -1;
  endfunction

  function automatic bit field_mandatory(int index);
    return !(index == 3 || index == 7 || index == 9);
  endfunction

  function automatic bit field_is_integer(int index);
    return index == 1 || index == 5 || index == 6 || index == 8;
  endfunction

  function automatic bit field_is_boolean(int index);
    return index == 7 || index == 9;
  endfunction

  // Read a BER length at pos inside parent_end
  function automatic int read_length(input byte unsigned octets[], input int parent_end,
                                     inout int pos, output int length);
    int count;
    byte unsigned first;
    length = 0;
    if (pos >= octets.size()) return REASON_TRUNCATED;
    if (pos >= parent_end) return REASON_BAD_LENGTH;
    first = octets[pos];
    pos++;
    if (first < 8'h80) begin
      length = first;
      return PARSE_OK;
    end
    if (first != 8'h81 && first != 8'h82) return REASON_UNSUPPORTED_LENGTH;
    count = int'(first) - 8'h80;
    for (int i = 0; i < count; i++) begin
      if (pos >= octets.size()) return REASON_TRUNCATED;
      if (pos >= parent_end) return REASON_BAD_LENGTH;
      length = (length << 8) | octets[pos];
      pos++;
    end
    return PARSE_OK;
  endfunction

  // Parse one frame in wire order
  function automatic frame_fields_t parse_frame(input byte unsigned octets[], input bit mac_error);
    frame_fields_t fields;
    int size;
    int offset;
    int header_length;
    int apdu_end;
    int pdu_end;
    int pos;
    int status;
    int length;
    int last_index;
    int index;
    int content_end;
    bit [15:0] ether_type;
    bit [31:0] value;

    fields = '{default: 0};
    fields.reason = PARSE_OK;
    size = octets.size();

    // MAC errors win
    if (mac_error || size > MAX_FRAME_OCTETS) begin
      fields.reason = REASON_MAC_ERROR;
      return fields;
    end

    // Ethernet header and tag
    if (size < 14) begin
      fields.reason = REASON_TRUNCATED;
      return fields;
    end
    for (int i = 0; i < 6; i++) fields.da = {fields.da[39:0], octets[i]};
    ether_type = {octets[12], octets[13]};
    offset = 14;
    if (ether_type == 16'h8100) begin
      if (size < 18) begin
        fields.reason = REASON_TRUNCATED;
        return fields;
      end
      fields.vid = {octets[14][3:0], octets[15]};
      ether_type = {octets[16], octets[17]};
      offset = 18;
    end
    if (ether_type != 16'h88B8) begin
      fields.reason = REASON_NON_GOOSE;
      return fields;
    end

    // GOOSE header
    if (size < offset + 4) begin
      fields.reason = REASON_TRUNCATED;
      return fields;
    end
    fields.appid  = {octets[offset], octets[offset+1]};
    header_length = {octets[offset+2], octets[offset+3]};
    if (header_length < 8) begin
      fields.reason = REASON_BAD_LENGTH;
      return fields;
    end
    if (header_length == 8) begin
      fields.reason = REASON_MISSING_FIELD;
      return fields;
    end
    if (size < offset + 8) begin
      fields.reason = REASON_TRUNCATED;
      return fields;
    end
    apdu_end = offset + header_length;
    pos = offset + 8;

    // goosePdu tag and length
    if (pos >= size) begin
      fields.reason = REASON_TRUNCATED;
      return fields;
    end
    if (octets[pos] != 8'h61) begin
      fields.reason = REASON_UNKNOWN_FIELD;
      return fields;
    end
    pos++;
    status = read_length(octets, apdu_end, pos, length);
    if (status != PARSE_OK) begin
      fields.reason = status;
      return fields;
    end
    pdu_end = pos + length;
    if (pdu_end != apdu_end) begin
      fields.reason = REASON_BAD_LENGTH;
      return fields;
    end

    // Children in order
    last_index = -1;
    while (pos < pdu_end) begin
      if (pos >= size) begin
        fields.reason = REASON_TRUNCATED;
        return fields;
      end
      index = field_index(octets[pos]);
      pos++;
      if (index < 0 || index <= last_index) begin
        fields.reason = REASON_UNKNOWN_FIELD;
        return fields;
      end
      for (int k = last_index + 1; k < index; k++) begin
        if (field_mandatory(k)) begin
          fields.reason = REASON_MISSING_FIELD;
          return fields;
        end
      end
      last_index = index;
      status = read_length(octets, pdu_end, pos, length);
      if (status != PARSE_OK) begin
        fields.reason = status;
        return fields;
      end
      content_end = pos + length;
      if (content_end > pdu_end) begin
        fields.reason = REASON_BAD_LENGTH;
        return fields;
      end
      if (field_is_integer(index)) begin
        if (length == 0 || length > 5) begin
          fields.reason = REASON_BAD_VALUE;
          return fields;
        end
        value = 0;
        for (int i = 0; i < length; i++) begin
          if (pos >= size) begin
            fields.reason = REASON_TRUNCATED;
            return fields;
          end
          if (i == 0 && length == 5 && octets[pos] != 8'h00) begin
            fields.reason = REASON_BAD_VALUE;
            return fields;
          end
          value = {value[23:0], octets[pos]};
          pos++;
        end
        case (index)
          1: fields.tal = value;
          5: fields.st_num = value;
          6: fields.sq_num = value;
          default: fields.conf_rev = value;
        endcase
      end else if (field_is_boolean(index)) begin
        if (length != 1) begin
          fields.reason = REASON_BAD_VALUE;
          return fields;
        end
        if (pos >= size) begin
          fields.reason = REASON_TRUNCATED;
          return fields;
        end
        if (index == 7) fields.simulation = octets[pos] != 0;
        else fields.ndscom = octets[pos] != 0;
        pos++;
      end else begin
        if (content_end > size) begin
          fields.reason = REASON_TRUNCATED;
          return fields;
        end
        pos = content_end;
      end
    end

    // Mandatory fields after the last one seen
    for (int k = last_index + 1; k < 12; k++) begin
      if (field_mandatory(k)) begin
        fields.reason = REASON_MISSING_FIELD;
        return fields;
      end
    end
    return fields;
  endfunction

  // Sticky interrupt bit whose setting time is only bounded
  class sticky_bit;
    bit value;
    bit poisoned;
    longint last_event;
    int window;

    function new(int window);
      this.window = window;
      this.last_event = -1000000;
    endfunction

    function void set(longint cycle);
      value = 1'b1;
      poisoned = 1'b0;
      last_event = cycle;
    endfunction

    function void clear(longint cycle);
      if (cycle - last_event <= window) poisoned = 1'b1;
      else begin
        value = 1'b0;
        poisoned = 1'b0;
      end
    endfunction

    function bit known(longint cycle);
      return !poisoned && (cycle - last_event > window);
    endfunction
  endclass

  // Transaction-level model of the block, stepped once per cycle
  class dmp_ref_model;

    // Observation bookkeeping
    longint cycle;
    bit in_reset;
    longint reset_rise;
    bit ready_seen;
    bit ready_last;
    longint c_ready;
    longint ready_changed;
    longint unsigned tod_now;
    longint unsigned tod_previous;
    longint unsigned tod_history[4096];
    longint last_time_step;
    longint unsigned step_threshold_ns;
    int errors;
    int error_kinds[string];
    bit quiet;

    // Registers
    bit [31:0] int_enable;
    bit [31:0] queue_threshold;
    bit [31:0] queue_age_limit;
    bit [31:0] action_0;
    bit [31:0] action_1;
    bit [31:0] cmd_value;
    bit [31:0] cmd_location;
    bit [31:0] cmd_sub_id;
    bit [31:0] cmd_key_da_lo;
    bit [31:0] cmd_key_da_hi;
    bit [31:0] cmd_key_vid_appid;
    bit [31:0] cmd_entry;
    bit [31:0] cmd_confrev;
    bit [31:0] cmd_config_flags;
    longint threshold_written;
    longint age_limit_written;

    // Command results, indexed by (offset - 0x80) / 4
    bit [31:0] result_regs[13];
    bit [31:0] result_mask[13];
    bit [31:0] staged_regs[13];
    bit [31:0] staged_mask[13];
    bit cmd_pending;
    bit cmd_acted;
    bit cmd_done_seen;
    longint cmd_access;
    longint cmd_s5;
    int cmd_opcode;
    int commands_completed;

    // Interrupt status
    sticky_bit overflow_bit;
    sticky_bit cmd_done_bit;
    sticky_bit overrun_bit;

    // Counters
    int unsigned reason_count[NUM_REASONS];
    int unsigned port_verdict_count[NUM_PORTS];
    int unsigned port_overrun_count[NUM_PORTS];
    int unsigned drop_count;
    bit counters_poisoned;
    longint last_frame_t0;
    longint last_overrun_t0;

    // Match table, config and state
    entry_t way_entries[2][NUM_BUCKETS][2];
    entry_t stash_entries[STASH_ENTRIES];
    sub_config_t configs[NUM_SUBS];
    sub_state_t states[NUM_SUBS];
    longint last_sup_write[NUM_SUBS];

    // Tap parsers
    bit port_in_frame[NUM_PORTS];
    bit port_accepted[NUM_PORTS];
    bit port_mac_error[NUM_PORTS];
    int port_octet_count[NUM_PORTS];
    byte unsigned port_octets[NUM_PORTS][$];
    bit port_have_last[NUM_PORTS];
    longint port_last_t0[NUM_PORTS];

    // Pipeline tokens by S5 cycle, and expected verdicts
    token_t tokens[longint];
    verdict_t verdicts[int];
    int port_pending[NUM_PORTS][$];
    int next_verdict_id;
    int frames_accepted;
    int frames_overrun;
    int reason_seen[NUM_REASONS];
    int frames_ignored;

    // Event queue, with the occupancy at admission and the level as read
    record_t records[$];
    int queue_level;
    int queue_occupancy;
    int head_index;
    int decide_index;
    int show_index;
    longint last_raise;
    longint last_pop;
    int records_raised;
    int records_popped;

    function new();
      overflow_bit = new(0);
      cmd_done_bit = new(CMD_MAX_CYCLES + 1);
      overrun_bit = new(VERDICT_LATENCY + 4);
      step_threshold_ns = 64'd1000;
      in_reset = 1'b1;
      for (int s = 0; s < NUM_SUBS; s++) configs[s] = '{default: 0};
      power_on();
    endfunction

    // Report a disagreement found by the model itself
    function void fail(string text);
      string kind = text.substr(0, 12);
      errors++;
      error_kinds[kind]++;
      if (error_kinds[kind] <= 4) $display("ERROR cycle %0d model: %s", cycle, text);
      else if (error_kinds[kind] == 5)
        $display("ERROR cycle %0d model: further errors like this not printed", cycle);
    endfunction

    // Return every register and volatile structure to its reset value
    function void power_on();
      ready_seen = 1'b0;
      ready_last = 1'b0;
      int_enable = 0;
      queue_threshold = QUEUE_THRESHOLD_RESET;
      queue_age_limit = QUEUE_AGE_LIMIT_RESET;
      action_0 = ACTION_0_RESET;
      action_1 = ACTION_1_RESET;
      cmd_value = 0;
      cmd_location = 0;
      cmd_sub_id = 0;
      cmd_key_da_lo = 0;
      cmd_key_da_hi = 0;
      cmd_key_vid_appid = 0;
      cmd_entry = 0;
      cmd_confrev = 0;
      cmd_config_flags = 0;
      threshold_written = -1000;
      age_limit_written = -1000;
      for (int i = 0; i < 13; i++) begin
        result_regs[i] = 0;
        result_mask[i] = '1;
      end
      cmd_pending = 1'b0;
      cmd_acted = 1'b0;
      cmd_done_seen = 1'b0;
      overflow_bit.value = 0;
      overflow_bit.poisoned = 0;
      cmd_done_bit.value = 0;
      cmd_done_bit.poisoned = 0;
      overrun_bit.value = 0;
      overrun_bit.poisoned = 0;
      foreach (reason_count[r]) reason_count[r] = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_verdict_count[p] = 0;
        port_overrun_count[p] = 0;
        port_in_frame[p] = 1'b0;
        port_accepted[p] = 1'b0;
        port_have_last[p] = 1'b0;
        port_octets[p].delete();
        foreach (port_pending[p][i]) verdicts.delete(port_pending[p][i]);
        port_pending[p].delete();
      end
      drop_count = 0;
      counters_poisoned = 1'b0;
      tokens.delete();
      records.delete();
      queue_level = 0;
      queue_occupancy = 0;
      head_index = 0;
      decide_index = 0;
      show_index = 0;
      last_raise = -1000;
      last_pop = -1000;

      // Initialization clears the table, the state and the flags
      for (int w = 0; w < 2; w++) begin
        for (int b = 0; b < NUM_BUCKETS; b++) begin
          for (int s = 0; s < 2; s++) way_entries[w][b][s] = '{default: 0};
        end
      end
      foreach (stash_entries[i]) stash_entries[i] = '{default: 0};
      for (int s = 0; s < NUM_SUBS; s++) begin
        states[s] = '{default: 0};
        last_sup_write[s] = -1000;
      end
    endfunction

    // Slot of the token at S0 in cycle c, which was taken in the cycle before
    function int slot_of(longint c);
      return int'(((c - c_ready - 1) % SLOT_PERIOD + SLOT_PERIOD) % SLOT_PERIOD);
    endfunction

    function longint next_slot(longint earliest, int slot);
      return earliest + ((slot - slot_of(earliest) + SLOT_PERIOD) % SLOT_PERIOD);
    endfunction

    function bit [1:0] action_of(int reason);
      bit [1:0] action;
      if (reason < 16) action = action_0[2*reason+:2];
      else action = action_1[2*(reason-16)+:2];
      return (action == 2'd3) ? 2'd1 : action;
    endfunction

    function longint unsigned tod_at(longint c);
      return tod_history[c%4096];
    endfunction

    // Table lookup with the priority rule
    function bit lookup(key_t key, output bit in_stash, output int way, output int bucket,
                        output int slot, output int stash_index, output entry_t entry);
      bit [8:0] index[2];
      index[0] = hash0(key);
      index[1] = hash1(key);
      in_stash = 0;
      way = 0;
      bucket = 0;
      slot = 0;
      stash_index = 0;
      entry = '{default: 0};
      for (int w = 0; w < 2; w++) begin
        for (int s = 0; s < 2; s++) begin
          if (way_entries[w][index[w]][s].valid && way_entries[w][index[w]][s].key == key) begin
            way = w;
            bucket = index[w];
            slot = s;
            entry = way_entries[w][index[w]][s];
            return 1'b1;
          end
        end
      end
      for (int i = 0; i < STASH_ENTRIES; i++) begin
        if (stash_entries[i].valid && stash_entries[i].key == key) begin
          in_stash = 1'b1;
          stash_index = i;
          entry = stash_entries[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Raise a record, which reaches the queue a fixed number of cycles later
    function void raise(bit kind, bit source, int sub, longint unsigned lapse);
      record_t record;
      record.kind = kind;
      record.source = source;
      record.sub_id = sub[9:0];
      record.timestamp = tod_now;
      record.raised = cycle;
      record.lapse_ns = lapse;
      record.time_stepped = last_time_step >= states[sub].armed_cycle;
      record.decided = 1'b0;
      record.dropped = 1'b0;
      records.push_back(record);
      records_raised++;
      last_raise = cycle;
    endfunction

    function void skip_dropped();
      while (head_index < decide_index && records[head_index].dropped) head_index++;
    endfunction

    // Keep or drop the records raised four cycles ago, ahead of this cycle's pop
    function void admit_records();
      while (decide_index < records.size() &&
             records[decide_index].raised <= cycle - QUEUE_DECIDE_CYCLES) begin
        records[decide_index].decided = 1'b1;
        if (queue_occupancy >= QUEUE_RECORDS) begin
          records[decide_index].dropped = 1'b1;
          drop_count++;
        end else queue_occupancy++;
        decide_index++;
      end
      skip_dropped();
    endfunction

    // Count the records raised five cycles ago from the next cycle on, after this cycle's
    // W1C, so that a drop and a clear of QUEUE_OVERFLOW in one cycle leave the bit set
    function void show_records();
      while (show_index < decide_index &&
             records[show_index].raised <= cycle - (QUEUE_VISIBLE_CYCLES - 1)) begin
        if (records[show_index].dropped) overflow_bit.set(cycle);
        else queue_level++;
        show_index++;
      end
    endfunction

    // Kept records that were never popped
    function int records_unread();
      int count = 0;
      for (int k = head_index; k < records.size(); k++) if (!records[k].dropped) count++;
      return count;
    endfunction

    // Sweeper decision of this cycle
    function void sweep();
      longint visit;
      int sub;
      visit = cycle - c_ready - SWEEP_DELAY;
      if (visit < 0) return;
      sub = int'(visit % NUM_SUBS);
      if (!states[sub].armed || states[sub].alarm) return;
      if (!units_at_least(now_units(tod_now), states[sub].deadline + GRACE_UNITS)) return;
      if (last_sup_write[sub] >= cycle - 3 && last_sup_write[sub] <= cycle - 1) return;
      states[sub].alarm = 1'b1;
      if (states[sub].sup_stored) raise(RECORD_ALARM, SOURCE_SWEEPER, sub, states[sub].lapse_ns);
    endfunction

    // Refresh of a subscription by a frame at S5
    function void refresh(int sub, longint unsigned timestamp, bit [31:0] tal);
      bit enable = configs[sub].sup_enable;
      if (states[sub].alarm) begin
        states[sub].alarm = 1'b0;
        if (enable) raise(RECORD_CLEAR, SOURCE_FRAME, sub, states[sub].lapse_ns);
      end else if (states[sub].armed && units_at_least(
              now_units(timestamp), states[sub].deadline + LATE_UNITS
          )) begin
        if (enable) begin
          raise(RECORD_ALARM, SOURCE_FRAME, sub, states[sub].lapse_ns);
          raise(RECORD_CLEAR, SOURCE_FRAME, sub, states[sub].lapse_ns);
        end
      end
      states[sub].armed = 1'b1;
      states[sub].deadline = deadline_units(timestamp, tal);
      states[sub].sup_stored = enable;
      states[sub].lapse_ns = timestamp + longint'(tal) * NS_PER_MS;
      states[sub].armed_cycle = cycle;
      last_sup_write[sub] = cycle;
    endfunction

    // Frame token at S5
    function void process_frame(token_t token);
      verdict_t verdict;
      frame_fields_t fields;
      entry_t entry;
      bit in_stash;
      int way;
      int bucket;
      int slot;
      int stash_index;
      int sub;
      int reason;
      bit [31:0] st_distance;
      bit [31:0] sq_distance;
      bit refreshes;

      fields = token.fields;
      reason = fields.reason;
      sub = 0;
      refreshes = 0;
      if (reason == PARSE_OK) begin
        if (!lookup(
                make_key(
                    fields.da, fields.vid, fields.appid
                ),
                in_stash,
                way,
                bucket,
                slot,
                stash_index,
                entry
            ))
          reason = REASON_UNMATCHED;
        else begin
          sub = entry.sub_id;
          if (!configs[sub].known)
            fail($sformatf(
                 "frame on port %0d matched subscription %0d whose config was never written",
                 token.port,
                 sub
                 ));
          if (fields.simulation != configs[sub].sim_mode) reason = REASON_SIMULATION;
          else if (fields.conf_rev != configs[sub].conf_rev) reason = REASON_CONFREV;
          else if (fields.ndscom) reason = REASON_NDSCOM;
          else if (!states[sub].state_valid || states[sub].alarm) begin
            reason = REASON_INITIAL;
            states[sub].st_num = fields.st_num;
            states[sub].sq_num = fields.sq_num;
            states[sub].state_valid = 1'b1;
            refreshes = 1'b1;
          end else begin
            st_distance = seq_distance(states[sub].st_num, fields.st_num);
            sq_distance = seq_distance(states[sub].sq_num, fields.sq_num);
            if (st_distance == 1) begin
              reason = REASON_NEW_EVENT;
              states[sub].st_num = fields.st_num;
              states[sub].sq_num = fields.sq_num;
              refreshes = 1'b1;
            end else if (seq_ahead(st_distance)) begin
              reason = REASON_MISSED;
              states[sub].st_num = fields.st_num;
              states[sub].sq_num = fields.sq_num;
              refreshes = 1'b1;
            end else if (st_distance == 0 && seq_ahead(sq_distance)) begin
              reason = REASON_RETRANSMISSION;
              states[sub].sq_num = fields.sq_num;
              refreshes = 1'b1;
            end else if (st_distance == 0 && sq_distance == 0) reason = REASON_DUPLICATE;
            else reason = REASON_STALE;
          end
          if (refreshes) refresh(sub, token.timestamp, fields.tal);
        end
      end

      // Fill in the verdict
      if (!verdicts.exists(token.verdict_id)) return;
      verdict = verdicts[token.verdict_id];
      verdict.resolved = 1'b1;
      verdict.s5 = cycle;
      verdict.reason = reason;
      verdict.hit = reason <= REASON_NDSCOM;
      verdict.sub_id = verdict.hit ? sub[9:0] : 10'd0;
      verdict.action = action_of(reason);
      verdicts[token.verdict_id] = verdict;
      reason_count[reason]++;
      reason_seen[reason]++;
      port_verdict_count[token.port]++;
    endfunction

    // Result register helpers
    function void stage(bit [11:0] offset, bit [31:0] value, bit [31:0] mask = '1);
      staged_regs[(offset-REG_RESULT_KEY_DA_LO)/4] = value;
      staged_mask[(offset-REG_RESULT_KEY_DA_LO)/4] = mask;
    endfunction

    // An entry never written since initialization has a known valid bit only
    function void stage_entry(entry_t entry);
      bit [31:0] mask = entry.payload_known ? '1 : '0;
      stage(REG_RESULT_KEY_DA_LO, entry.key[59:28], mask);
      stage(REG_RESULT_KEY_DA_HI, {16'h0, entry.key[75:60]}, mask);
      stage(REG_RESULT_KEY_VID_APPID, {4'h0, entry.key[27:0]}, mask);
      stage(REG_RESULT_ENTRY, {entry.valid, 21'h0, entry.sub_id}, mask | 32'h8000_0000);
    endfunction

    // Host command token at S5
    function void process_command(token_t token);
      key_t key;
      entry_t entry;
      bit in_stash;
      int way;
      int bucket;
      int slot;
      int stash_index;
      int sub;
      bit hit;

      for (int i = 0; i < 13; i++) begin
        staged_regs[i] = 0;
        staged_mask[i] = '1;
      end
      key = {cmd_key_da_hi[15:0], cmd_key_da_lo, cmd_key_vid_appid[27:16], cmd_key_vid_appid[15:0]};
      way = cmd_location[12];
      bucket = cmd_location[8:0];
      slot = cmd_location[16];
      stash_index = cmd_location[22:20];
      sub = cmd_sub_id[9:0];
      case (token.opcode)
        OP_ENTRY_WRITE: begin
          way_entries[way][bucket][slot] = '{cmd_entry[31], 1'b1, key, cmd_entry[9:0]};
        end
        OP_ENTRY_READ: stage_entry(way_entries[way][bucket][slot]);
        OP_STASH_WRITE: begin
          stash_entries[stash_index] = '{cmd_entry[31], 1'b1, key, cmd_entry[9:0]};
        end
        OP_STASH_READ: stage_entry(stash_entries[stash_index]);
        OP_LOOKUP: begin
          hit = lookup(key, in_stash, way, bucket, slot, stash_index, entry);
          if (hit) begin
            stage(REG_RESULT_LOCATION, {
                  hit,
                  2'b00,
                  in_stash,
                  5'h0,
                  3'(stash_index),
                  3'h0,
                  1'(slot),
                  3'h0,
                  1'(way),
                  3'h0,
                  9'(bucket)
                  });
            stage_entry(entry);
          end
          stage(REG_RESULT_HASH, {7'h0, hash1(key), 7'h0, hash0(key)});
        end
        OP_CONFIG_WRITE: begin
          configs[sub] = '{1'b1, cmd_confrev, cmd_config_flags[0], cmd_config_flags[1]};
          if (token.clear_state) begin
            states[sub].state_valid = 1'b0;
            states[sub].armed = 1'b0;
            states[sub].alarm = 1'b0;
            last_sup_write[sub] = cycle;
          end
        end
        OP_CONFIG_READ: begin
          stage(REG_RESULT_CONFREV, configs[sub].conf_rev, configs[sub].known ? '1 : '0);
          stage(REG_RESULT_CONFIG_FLAGS, {30'h0, configs[sub].sup_enable, configs[sub].sim_mode},
                configs[sub].known ? '1 : '0);
        end
        OP_STATE_READ: begin
          stage(REG_RESULT_STNUM, states[sub].st_num);
          stage(REG_RESULT_SQNUM, states[sub].sq_num);
          stage(REG_RESULT_STATE_FLAGS, {
                29'h0, states[sub].alarm, states[sub].armed, states[sub].state_valid});
          stage(REG_RESULT_DEADLINE_LO, states[sub].deadline[31:0]);
          stage(REG_RESULT_DEADLINE_HI, {18'h0, states[sub].deadline[45:32]});
        end
        OP_STATE_RESET: begin
          states[sub].state_valid = 1'b0;
          states[sub].armed = 1'b0;
          states[sub].alarm = 1'b0;
          last_sup_write[sub] = cycle;
        end
        default: fail($sformatf("command with opcode %0d reached S5", token.opcode));
      endcase
      cmd_acted = 1'b1;
    endfunction

    // Finish the outstanding command once it has acted and is known done
    function void try_complete();
      if (!cmd_pending || !cmd_acted) return;
      if (!cmd_done_seen && cycle < cmd_access + CMD_MAX_CYCLES) return;
      for (int i = 0; i < 13; i++) begin
        result_regs[i] = staged_regs[i];
        result_mask[i] = staged_mask[i];
      end
      cmd_pending = 1'b0;
      commands_completed++;
    endfunction

    // Busy in cycle c: 0, 1 or 2 for not known. A command completes between its S5 and 24
    // cycles after its write, and BUSY is still 1 in the completion cycle.
    function int busy_at(longint c, int slack = 0);
      if (!cmd_pending) return 0;
      if (c >= cmd_access + 1 && c <= cmd_s5) return 1;
      if (c > cmd_access + CMD_MAX_CYCLES + slack) return 0;
      return 2;
    endfunction

    // Offsets that exist
    function bit listed(bit [11:0] offset);
      if (offset[1:0] != 0) return 1'b0;
      if (offset <= REG_QUEUE_AGE_LIMIT) return 1'b1;
      if (offset == REG_ACTION_0 || offset == REG_ACTION_1) return 1'b1;
      if (offset >= REG_CMD && offset <= REG_CMD_CONFIG_FLAGS) return 1'b1;
      if (offset >= REG_RESULT_KEY_DA_LO && offset <= REG_RESULT_DEADLINE_HI) return 1'b1;
      if (offset >= REG_QUEUE_LEVEL && offset <= REG_QUEUE_DROP_COUNT) return 1'b1;
      if (offset >= REG_REASON_COUNT && offset < REG_REASON_COUNT + 4 * NUM_REASONS) return 1'b1;
      if (offset >= REG_PORT_VERDICT_COUNT && offset < REG_PORT_OVERRUN_COUNT + 4 * NUM_PORTS)
        return 1'b1;
      return 1'b0;
    endfunction

    function bit is_command_register(bit [11:0] offset);
      return offset >= REG_CMD && offset <= REG_CMD_CONFIG_FLAGS;
    endfunction

    // No record raised recently enough to be in flight to the head
    function bit queue_stable(longint c);
      return c - last_raise >= QUEUE_VISIBLE_CYCLES;
    endfunction

    function bit queue_settled(longint c);
      return c - last_pop > 2;
    endfunction

    function bit counters_quiet(longint c);
      return !counters_poisoned && c - last_frame_t0 > VERDICT_LATENCY + 4 &&
          c - last_overrun_t0 > VERDICT_LATENCY + 4;
    endfunction

    // Expected INT_STATUS with a mask of the bits that are known
    function void int_status_at(longint c, output bit [31:0] value, output bit [31:0] known);
      longint unsigned age;
      longint unsigned limit;
      value = 0;
      known = 0;
      if (queue_settled(c) && c - threshold_written > 3) begin
        known[INT_QUEUE_LEVEL] = 1'b1;
        value[INT_QUEUE_LEVEL] = queue_level != 0 && queue_level >= int'(queue_threshold[11:0]);
      end
      if (queue_settled(
              c
          ) && c - last_raise > QUEUE_VISIBLE_CYCLES + 1 && c - age_limit_written > 3) begin
        limit = queue_age_limit;
        if (queue_level == 0) begin
          known[INT_QUEUE_AGE] = 1'b1;
        end else begin
          age = tod_now - records[head_index].timestamp;
          if (age >= limit + 200 || age + 200 <= limit) begin
            known[INT_QUEUE_AGE] = 1'b1;
            value[INT_QUEUE_AGE] = age >= limit;
          end
        end
      end
      known[INT_QUEUE_OVERFLOW] = overflow_bit.known(c);
      value[INT_QUEUE_OVERFLOW] = overflow_bit.value;
      known[INT_CMD_DONE] = cmd_done_bit.known(c);
      value[INT_CMD_DONE] = cmd_done_bit.value;
      known[INT_TAP_OVERRUN] = overrun_bit.known(c);
      value[INT_TAP_OVERRUN] = overrun_bit.value;
      known[31:5] = '1;
    endfunction

    // Expected irq, or 2 when not known
    function int irq_at(longint c);
      bit [31:0] value;
      bit [31:0] known;
      int_status_at(c, value, known);
      if ((value & int_enable & known) != 0) return 1;
      if ((int_enable[4:0] & ~known[4:0]) != 0) return 2;
      return 0;
    endfunction

    // Expected read data with a mask of known bits, before this cycle's updates
    function void predict_read(bit [11:0] offset, longint c, output bit [31:0] value,
                               output bit [31:0] known, output bit slverr);
      int index;
      int busy;
      value  = 0;
      known  = '1;
      slverr = !listed(offset);
      if (slverr) return;
      busy = busy_at(c);
      case (offset)
        REG_ID: value = ID_VALUE;
        REG_CTRL, REG_QUEUE_POP: known = 0;
        REG_STATUS: begin
          value[0] = ready_last;
          if (c - ready_changed <= 3) known[0] = 1'b0;
          value[1] = busy == 1;
          if (busy == 2) known[1] = 1'b0;
        end
        REG_CMD_STATUS: begin
          value[0] = busy == 1;
          if (busy == 2) known[0] = 1'b0;
        end
        REG_INT_STATUS: int_status_at(c, value, known);
        REG_INT_ENABLE: value = int_enable;
        REG_QUEUE_THRESHOLD: value = queue_threshold;
        REG_QUEUE_AGE_LIMIT: value = queue_age_limit;
        REG_ACTION_0: value = action_0;
        REG_ACTION_1: value = action_1;
        REG_CMD: value = cmd_value;
        REG_CMD_LOCATION: value = cmd_location;
        REG_CMD_SUB_ID: value = cmd_sub_id;
        REG_CMD_KEY_DA_LO: value = cmd_key_da_lo;
        REG_CMD_KEY_DA_HI: value = cmd_key_da_hi;
        REG_CMD_KEY_VID_APPID: value = cmd_key_vid_appid;
        REG_CMD_ENTRY: value = cmd_entry;
        REG_CMD_CONFREV: value = cmd_confrev;
        REG_CMD_CONFIG_FLAGS: value = cmd_config_flags;
        REG_QUEUE_LEVEL: value = queue_level;
        REG_QUEUE_HEAD_INFO, REG_QUEUE_HEAD_TS_LO, REG_QUEUE_HEAD_TS_HI: begin
          if (queue_level != 0) begin
            if (offset == REG_QUEUE_HEAD_INFO)
              value = {
                1'b1,
                13'h0,
                records[head_index].source,
                records[head_index].kind,
                6'h0,
                records[head_index].sub_id
              };
            else if (offset == REG_QUEUE_HEAD_TS_LO) value = records[head_index].timestamp[31:0];
            else value = records[head_index].timestamp[63:32];
          end
        end
        REG_QUEUE_DROP_COUNT: begin
          value = drop_count;
          if (counters_poisoned) known = 0;
        end
        default: begin
          if (offset >= REG_RESULT_KEY_DA_LO && offset <= REG_RESULT_DEADLINE_HI) begin
            index = (offset - REG_RESULT_KEY_DA_LO) / 4;
            value = result_regs[index];
            known = result_mask[index];

            // Old results stay until the command completes, new ones are known after
            if (cmd_pending && c > cmd_s5)
              known &= staged_mask[index] & ~(result_regs[index] ^ staged_regs[index]);
          end else if (offset >= REG_REASON_COUNT && offset < REG_REASON_COUNT + 4 * NUM_REASONS) begin
            value = reason_count[(offset-REG_REASON_COUNT)/4];
            if (!counters_quiet(c)) known = 0;
          end else if (offset >= REG_PORT_VERDICT_COUNT && offset < REG_PORT_OVERRUN_COUNT) begin
            value = port_verdict_count[(offset-REG_PORT_VERDICT_COUNT)/4];
            if (!counters_quiet(c)) known = 0;
          end else begin
            value = port_overrun_count[(offset-REG_PORT_OVERRUN_COUNT)/4];
            if (!counters_quiet(c)) known = 0;
          end
        end
      endcase
    endfunction

    // Mask of the bytes enabled by pstrb
    function bit [31:0] byte_mask(bit [3:0] strobe);
      return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe, bit [31:0] fields);
      bit [31:0] mask = byte_mask(strobe) & fields;
      return (old & ~mask) | (data & mask);
    endfunction

    // One APB access phase
    function void apb_access(observation_t obs);
      bit expected;
      bit certain;
      int busy;
      bit [31:0] data;
      bit [31:0] new_cmd;
      token_t token;
      bit [11:0] offset = obs.paddr;

      // Error response
      certain  = 1'b1;
      expected = !listed(offset);
      if (obs.pwrite && !expected && is_command_register(offset)) begin
        busy = busy_at(cycle, 1);
        if (!ready_last) expected = 1'b1;
        else if (busy == 1) expected = 1'b1;
        else if (offset == REG_CMD && (merge(
                cmd_value, obs.pwdata, obs.pstrb, 32'h10F
            ) & 32'hF) inside {0, [10 : 15]})
          expected = 1'b1;
        else if (busy == 2) certain = 1'b0;
      end
      if (certain && obs.pslverr != expected)
        fail($sformatf(
             "APB %s of 0x%03h: pslverr %0d, expected %0d",
             obs.pwrite ? "write" : "read",
             offset,
             obs.pslverr,
             expected
             ));
      if (!certain) begin
        expected = obs.pslverr;
        if (!obs.pslverr) begin
          cmd_done_seen = 1'b1;
          try_complete();
        end
      end
      if (!obs.pwrite || expected) return;

      // Register writes
      data = obs.pwdata;
      case (offset)
        REG_CTRL: begin
          if (data[0]) begin
            if (!counters_quiet(cycle)) counters_poisoned = 1'b1;
            else counters_poisoned = 1'b0;
            foreach (reason_count[r]) reason_count[r] = 0;
            for (int p = 0; p < NUM_PORTS; p++) begin
              port_verdict_count[p] = 0;
              port_overrun_count[p] = 0;
            end
            drop_count = 0;
          end
        end
        REG_INT_STATUS: begin
          if (data[INT_QUEUE_OVERFLOW]) overflow_bit.clear(cycle);
          if (data[INT_CMD_DONE]) cmd_done_bit.clear(cycle);
          if (data[INT_TAP_OVERRUN]) overrun_bit.clear(cycle);
        end
        REG_INT_ENABLE: int_enable = merge(int_enable, data, obs.pstrb, 32'h1F);
        REG_QUEUE_THRESHOLD: begin
          queue_threshold   = merge(queue_threshold, data, obs.pstrb, 32'hFFF);
          threshold_written = cycle;
        end
        REG_QUEUE_AGE_LIMIT: begin
          queue_age_limit   = merge(queue_age_limit, data, obs.pstrb, 32'hFFFF_FFFF);
          age_limit_written = cycle;
        end
        REG_ACTION_0: action_0 = merge(action_0, data, obs.pstrb, 32'hFFFF_FFFF);
        REG_ACTION_1: action_1 = merge(action_1, data, obs.pstrb, 32'hF);
        REG_CMD_LOCATION: cmd_location = merge(cmd_location, data, obs.pstrb, 32'h0071_11FF);
        REG_CMD_SUB_ID: cmd_sub_id = merge(cmd_sub_id, data, obs.pstrb, 32'h3FF);
        REG_CMD_KEY_DA_LO: cmd_key_da_lo = merge(cmd_key_da_lo, data, obs.pstrb, 32'hFFFF_FFFF);
        REG_CMD_KEY_DA_HI: cmd_key_da_hi = merge(cmd_key_da_hi, data, obs.pstrb, 32'hFFFF);
        REG_CMD_KEY_VID_APPID:
        cmd_key_vid_appid = merge(cmd_key_vid_appid, data, obs.pstrb, 32'h0FFF_FFFF);
        REG_CMD_ENTRY: cmd_entry = merge(cmd_entry, data, obs.pstrb, 32'h8000_03FF);
        REG_CMD_CONFREV: cmd_confrev = merge(cmd_confrev, data, obs.pstrb, 32'hFFFF_FFFF);
        REG_CMD_CONFIG_FLAGS: cmd_config_flags = merge(cmd_config_flags, data, obs.pstrb, 32'h3);
        REG_CMD: begin
          new_cmd = merge(cmd_value, data, obs.pstrb, 32'h10F);
          cmd_value = new_cmd;
          token = '{default: 0};
          token.is_command = 1'b1;
          token.opcode = new_cmd[3:0];
          token.clear_state = new_cmd[8];
          token.access_cycle = cycle;
          token.s0 = next_slot(cycle + ACCESS_TO_S0, HOST_SLOT);
          tokens[token.s0+S0_TO_S5] = token;
          cmd_pending = 1'b1;
          cmd_acted = 1'b0;
          cmd_done_seen = 1'b0;
          cmd_access = cycle;
          cmd_s5 = token.s0 + S0_TO_S5;
          cmd_opcode = token.opcode;
          cmd_done_bit.set(cycle);
        end
        REG_QUEUE_POP: begin
          if (queue_level > 0) begin
            queue_level--;
            queue_occupancy--;
            records_popped++;
            head_index++;
            skip_dropped();
          end
          last_pop = cycle;
        end
        default: ;
      endcase
    endfunction

    // Tap beats of this cycle
    function void taps(observation_t obs);
      bit [1:0] keep;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!obs.tap_tvalid[p]) continue;
        if (!port_in_frame[p]) begin
          port_in_frame[p] = 1'b1;
          port_accepted[p] = obs.ready;
          port_mac_error[p] = 1'b0;
          port_octet_count[p] = 0;
          port_octets[p].delete();
        end
        keep = obs.tap_tkeep[p];
        if (obs.tap_tuser[p]) port_mac_error[p] = 1'b1;
        if (!(keep == 2'b11 || (keep == 2'b01 && obs.tap_tlast[p]))) port_mac_error[p] = 1'b1;
        if (port_accepted[p] && port_octet_count[p] <= MAX_FRAME_OCTETS) begin
          port_octets[p].push_back(obs.tap_tdata[p][7:0]);
          if (keep != 2'b01) port_octets[p].push_back(obs.tap_tdata[p][15:8]);
        end
        port_octet_count[p] += (keep == 2'b01) ? 1 : 2;
        if (obs.tap_tlast[p]) end_frame(p, obs);
      end
    endfunction

    // A frame ends on its tlast beat
    function void end_frame(int p, observation_t obs);
      byte unsigned octets[];
      verdict_t verdict;
      token_t token;
      port_in_frame[p] = 1'b0;
      if (!port_accepted[p]) begin
        frames_ignored++;
        return;
      end

      // Tap rule
      if (port_have_last[p] && cycle - port_last_t0[p] < TAP_RULE_CYCLES) begin
        port_overrun_count[p]++;
        frames_overrun++;
        overrun_bit.set(cycle);
        last_overrun_t0 = cycle;
        return;
      end
      port_have_last[p] = 1'b1;
      port_last_t0[p] = cycle;
      last_frame_t0 = cycle;
      frames_accepted++;

      octets = new[port_octets[p].size()];
      foreach (octets[i]) octets[i] = port_octets[p][i];
      verdict = '{default: 0};
      verdict.id = next_verdict_id++;
      verdict.port = p;
      verdict.t0 = cycle;
      verdict.timestamp = tod_now;
      verdict.fields =
          parse_frame(octets, port_mac_error[p] || port_octet_count[p] > MAX_FRAME_OCTETS);
      verdicts[verdict.id] = verdict;
      port_pending[p].push_back(verdict.id);

      token = '{default: 0};
      token.port = p;
      token.s0 = next_slot(cycle + TLAST_TO_S0, p);
      token.verdict_id = verdict.id;
      token.fields = verdict.fields;
      token.timestamp = tod_now;
      tokens[token.s0+S0_TO_S5] = token;
    endfunction

    // Everything discarded by a reset
    function void enter_reset();
      power_on();
      in_reset = 1'b1;
    endfunction

    // Advance the model by one cycle of observed inputs and outputs
    function void step(longint c, observation_t obs);
      cycle = c;
      tod_previous = tod_now;
      tod_now = obs.tod_ns;
      tod_history[c%4096] = obs.tod_ns;
      if (tod_now < tod_previous || tod_now - tod_previous > step_threshold_ns) last_time_step = c;

      // Reset
      if (!obs.rst_n) begin
        if (!in_reset) enter_reset();
        return;
      end
      if (in_reset) begin
        in_reset   = 1'b0;
        reset_rise = c;
      end

      // Ready
      if (obs.ready != ready_last) ready_changed = c;
      if (obs.ready && !ready_seen) begin
        ready_seen = 1'b1;
        c_ready = c;
        if (c - reset_rise != RESET_SYNC_CYCLES + INIT_CYCLES)
          $display("NOTE cycle %0d: ready rose %0d cycles after rst_n rose", c, c - reset_rise);
      end
      if (!obs.ready && ready_seen) fail("ready fell without a reset");
      ready_last = obs.ready;

      // Sweeper, then the token at S5
      if (ready_seen) begin
        sweep();
        if (tokens.exists(c)) begin
          if (tokens[c].is_command) process_command(tokens[c]);
          else process_frame(tokens[c]);
          tokens.delete(c);
        end
      end
      try_complete();

      // Queue admission, host access, queue visibility and taps
      admit_records();
      if (obs.psel && obs.penable && obs.pready) apb_access(obs);
      show_records();
      if (c >= reset_rise + RESET_SYNC_CYCLES) taps(obs);
    endfunction

    // Hand-worked cases from the specification
    function int self_test();
      int failures = 0;
      key_t key;
      byte unsigned frame[];

      key = make_key(48'h010C_CD01_0001, 12'd0, 16'h0001);
      if (hash0(key) != 9'h161 || hash1(key) != 9'h002) begin
        $display("ERROR self-test: hash example 1 gives 0x%03h 0x%03h", hash0(key), hash1(key));
        failures++;
      end
      key = make_key(48'h010C_CD01_01FF, 12'd100, 16'h3FFF);
      if (hash0(key) != 9'h1A5 || hash1(key) != 9'h053) begin
        $display("ERROR self-test: hash example 2 gives 0x%03h 0x%03h", hash0(key), hash1(key));
        failures++;
      end

      // Sequence distance across the wrap
      if (seq_distance(32'hFFFF_FFFF, 32'd1) != 1) failures++;
      if (seq_distance(32'hFFFF_FFFE, 32'd1) != 2) failures++;
      if (seq_distance(32'd5, 32'd5) != 0) failures++;
      if (seq_distance(32'hFFFF_FFFE, 32'd0) != 1) failures++;
      if (seq_distance(32'hFFFF_FFFF, 32'd0) != 0) failures++;
      if (seq_ahead(seq_distance(32'd1, 32'hFFFF_FFFF))) failures++;
      if (!seq_ahead(seq_distance(32'd10, 32'd11))) failures++;
      if (seq_ahead(seq_distance(32'd0, 32'h8000_0000))) failures++;
      if (!seq_ahead(seq_distance(32'd0, 32'h7FFF_FFFF))) failures++;

      // Deadline rounding and wrap
      if (deadline_units(64'd1000, 32'd1) != 46'd3911) failures++;
      if (deadline_units(64'd192, 32'd1) != 46'd3907) failures++;
      if (deadline_units(64'hFFFF_FFFF_FFF0_BEC0, 32'd1) != 46'd1) failures++;
      if (deadline_units(64'h003F_FFFF_FFFF_FE00, 32'd1) != 46'd3905) failures++;
      if (!units_at_least(46'd2, 46'h3FFF_FFFF_FFFF)) failures++;
      if (units_at_least(46'h3FFF_FFFF_FFFF, 46'd2)) failures++;

      // Smallest complete goosePdu
      frame = new[14 + 8 + 2 + 3 * 9];
      foreach (frame[i]) frame[i] = 0;
      frame[12] = 8'h88;
      frame[13] = 8'hB8;
      frame[14] = 8'h00;
      frame[15] = 8'h07;
      frame[17] = 8'(8 + 2 + 27);
      frame[22] = 8'h61;
      frame[23] = 8'd27;
      begin
        byte unsigned tags[9] = '{8'h80, 8'h81, 8'h82, 8'h84, 8'h85, 8'h86, 8'h88, 8'h8A, 8'hAB};
        for (int i = 0; i < 9; i++) begin
          frame[24+3*i] = tags[i];
          frame[25+3*i] = 8'd1;
          frame[26+3*i] = 8'(i + 1);
        end
      end
      begin
        frame_fields_t fields = parse_frame(frame, 1'b0);
        if (fields.reason != PARSE_OK || fields.appid != 16'h0007 || fields.tal != 2 ||
            fields.st_num != 5 || fields.sq_num != 6 || fields.conf_rev != 7) begin
          $display("ERROR self-test: minimal frame parses as %s", reason_name(fields.reason));
          failures++;
        end
        frame[26] = 8'h00;
        frame[25] = 8'h80;
        if (parse_frame(frame, 1'b0).reason != REASON_UNSUPPORTED_LENGTH) failures++;
        frame[25] = 8'd1;
        frame[17] = 8'd8;
        if (parse_frame(frame, 1'b0).reason != REASON_MISSING_FIELD) failures++;
        frame[17] = 8'd7;
        if (parse_frame(frame, 1'b0).reason != REASON_BAD_LENGTH) failures++;
        frame[17] = 8'd60;
        if (parse_frame(frame, 1'b0).reason != REASON_BAD_LENGTH) failures++;
      end
      if (failures != 0) $display("ERROR self-test: %0d hand-worked cases failed", failures);
      return failures;
    endfunction

  endclass

endpackage
