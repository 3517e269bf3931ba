// Transparent-clock engine reference model

package dmp_tc_model_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_tc_pkg::*;

  typedef byte unsigned dmp_tc_octets_t[$];

  // Cycles from rst_n sampled high to the first cycle with ready
  localparam int RESET_SYNC_CYCLES = 2;

  // One clock period in correctionField units
  localparam longint unsigned PERIOD_UNITS = 64'd819200;

  // Common header length and the offsets used inside it
  localparam int HEADER_OCTETS = 34;
  localparam int HEADER_DOMAIN = 4;
  localparam int HEADER_CORRECTION = 8;
  localparam int HEADER_SEQUENCE_ID = 30;

  // Per-frame outcome of a corrector, one counter each
  typedef enum int {
    RESULT_UNCHANGED = 0,
    RESULT_CORRECTED = 1,
    RESULT_SATURATED = 2
  } dmp_tc_result_e;

  // Reasons for a saturated correctionField
  typedef enum int {
    SATURATE_NONE = 0,
    SATURATE_STAMP_INVALID = 1,
    SATURATE_EPOCH = 2,
    SATURATE_RESIDENCE = 3,
    SATURATE_OVERFLOW = 4
  } dmp_tc_saturate_e;

  // What the frame walk finds
  typedef struct {
    int length;
    bit vlan;
    bit hsr;
    int ethertype_offset;
    bit [15:0] ethertype;
    bit ptp;
    bit ptp_any_length;
    int header_offset;
    int correction_offset;
    dmp_tc_class_e msg_class;
    bit [MESSAGE_TYPE_W-1:0] message_type;
    bit [DOMAIN_W-1:0] domain;
    bit [SEQUENCE_ID_W-1:0] sequence_id;
    bit [CORRECTION_W-1:0] correction;
  } dmp_tc_walk_t;

  // What a corrector makes of one frame
  typedef struct {
    dmp_tc_octets_t octets;
    bit tuser;
    bit damaged;
    bit fcs_bad;
    bit apply;
    bit add_link_delay;
    dmp_tc_result_e result;
    dmp_tc_saturate_e reason;
    bit [STAMP_TIME_W-1:0] residence;
    bit [CORRECTION_W-1:0] correction_in;
    bit [CORRECTION_W-1:0] correction_out;
    dmp_tc_walk_t walk;
  } dmp_tc_correction_t;

  // Ethernet CRC-32 of the first count octets, as the FCS value sent low octet first
  function automatic bit [31:0] frame_crc(dmp_tc_octets_t octets, int count = -1);
    bit [31:0] crc = 32'hFFFF_FFFF;
    if (count < 0 || count > octets.size()) count = octets.size();
    for (int i = 0; i < count; i++) begin
      crc ^= 32'(octets[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // FCS carried in the last four octets
  function automatic bit [31:0] frame_fcs(dmp_tc_octets_t octets);
    int n = octets.size();
    if (n < FCS_OCTETS) return 32'h0;
    return {octets[n-1], octets[n-2], octets[n-3], octets[n-4]};
  endfunction

  // Append a good FCS
  function automatic dmp_tc_octets_t append_fcs(dmp_tc_octets_t octets);
    bit [31:0] crc = frame_crc(octets);
    dmp_tc_octets_t result = octets;
    for (int i = 0; i < 4; i++) result.push_back(crc[8*i+:8]);
    return result;
  endfunction

  // Replace the last four octets with the CRC of the octets before them, inverted on request
  function automatic dmp_tc_octets_t write_fcs(dmp_tc_octets_t octets, bit invert = 1'b0);
    dmp_tc_octets_t result = octets;
    int n = octets.size();
    bit [31:0] crc;
    if (n < FCS_OCTETS) return result;
    crc = frame_crc(octets, n - FCS_OCTETS);
    if (invert) crc = ~crc;
    for (int i = 0; i < 4; i++) result[n-4+i] = crc[8*i+:8];
    return result;
  endfunction

  function automatic bit fcs_good(dmp_tc_octets_t octets);
    int n = octets.size();
    if (n < FCS_OCTETS) return 1'b0;
    return frame_crc(octets, n - FCS_OCTETS) == frame_fcs(octets);
  endfunction

  // Frame walk shared by the stampers and the correctors
  function automatic dmp_tc_walk_t walk_frame(dmp_tc_octets_t octets);
    dmp_tc_walk_t walk;
    int position = 12;
    int n = octets.size();
    walk.length = n;
    walk.vlan = 1'b0;
    walk.hsr = 1'b0;
    walk.ethertype_offset = 0;
    walk.ethertype = '0;
    walk.ptp = 1'b0;
    walk.ptp_any_length = 1'b0;
    walk.header_offset = 0;
    walk.correction_offset = 0;
    walk.msg_class = CLASS_OTHER;
    walk.message_type = '0;
    walk.domain = '0;
    walk.sequence_id = '0;
    walk.correction = '0;

    // Skip the optional tags
    if (n >= position + 2 && {octets[position], octets[position+1]} == TPID_VLAN) begin
      walk.vlan = 1'b1;
      position += 4;
    end
    if (n >= position + 2 && {octets[position], octets[position+1]} == ETHERTYPE_HSR) begin
      walk.hsr = 1'b1;
      position += 6;
    end
    walk.ethertype_offset = position;
    if (n < position + 2) return walk;
    walk.ethertype = {octets[position], octets[position+1]};
    walk.header_offset = position + 2;
    walk.correction_offset = walk.header_offset + HEADER_CORRECTION;

    // EtherType and versionPTP, then what the frame holds of the common header
    if (walk.ethertype != ETHERTYPE_PTP) return walk;
    if (n < walk.header_offset + 2) return walk;
    if (octets[walk.header_offset+1][3:0] != PTP_VERSION) return walk;
    walk.ptp_any_length = 1'b1;
    walk.message_type   = octets[walk.header_offset][3:0];
    if (n > walk.header_offset + HEADER_DOMAIN)
      walk.domain = octets[walk.header_offset+HEADER_DOMAIN];
    if (n >= walk.correction_offset + 8)
      for (int i = 0; i < 8; i++)
      walk.correction = {walk.correction[55:0], octets[walk.correction_offset+i]};
    if (n < walk.header_offset + HEADER_OCTETS) return walk;

    // A PTP message holds the whole common header
    walk.ptp = 1'b1;
    walk.msg_class = walk.message_type <= MSG_PDELAY_RESP ? CLASS_EVENT : CLASS_GENERAL;
    walk.sequence_id = {
      octets[walk.header_offset+HEADER_SEQUENCE_ID], octets[walk.header_offset+HEADER_SEQUENCE_ID+1]
    };
    return walk;
  endfunction

  // Domain filter of the configuration
  function automatic bit domain_passes(dmp_tc_walk_t walk, dmp_tc_config_t settings);
    return !settings.domain_filter || walk.domain == settings.domain;
  endfunction

  // Wire times in correctionField units
  function automatic bit [WIRE_TIME_W-1:0] ingress_wire_time(
      bit [TOD_W-1:0] tod, bit [LATENCY_W-1:0] rx_latency, bit [OFFSET_W-1:0] offset);
    return {tod[47:0], 16'h0} - 64'(rx_latency) - 64'(offset);
  endfunction

  function automatic bit [WIRE_TIME_W-1:0] egress_wire_time(
      bit [TOD_W-1:0] tod, bit [LATENCY_W-1:0] tx_latency, bit [OFFSET_W-1:0] offset);
    return {tod[47:0], 16'h0} + 64'(tx_latency) + 64'(offset);
  endfunction

  // A tod_ns increment outside the range is a step, a backward one always
  function automatic bit tod_step(bit [TOD_W-1:0] previous, bit [TOD_W-1:0] current,
                                  bit [31:0] step_min, bit [31:0] step_max);
    bit [TOD_W-1:0] increment = current - previous;
    return increment < 64'(step_min) || increment > 64'(step_max);
  endfunction

  // Which event messages a source calls for, and whether the link delay goes in
  function automatic bit source_corrects(dmp_tc_sideband_t sideband, dmp_tc_mode_e mode,
                                         bit [MESSAGE_TYPE_W-1:0] message_type,
                                         output bit add_link_delay);
    add_link_delay = 1'b0;
    if (sideband.ingress_port < SOURCE_PORT_W'(NUM_PORTS)) begin
      if (mode == MODE_E2E) return 1'b1;
      add_link_delay = message_type == MSG_SYNC;
      return message_type == MSG_SYNC;
    end
    if (sideband.ingress_port == HOST_PORT) return sideband.one_step;
    return 1'b0;
  endfunction

  // One frame through a corrector, given the configuration at its first beat, the
  // ingress port's link delay, its egress wire time T_out and the epoch E(a)
  function automatic dmp_tc_correction_t correct_frame(
      dmp_tc_octets_t octets, bit tuser, dmp_tc_sideband_t sideband, dmp_tc_config_t settings,
      bit [LATENCY_W-1:0] link_delay, bit [WIRE_TIME_W-1:0] t_out, bit [EPOCH_W-1:0] epoch);
    dmp_tc_correction_t result;
    int n = octets.size();
    int needed;
    bit [CORRECTION_W-1:0] sum;
    bit [47:0] limit;
    result.octets = octets;
    result.tuser = tuser;
    result.damaged = tuser;
    result.fcs_bad = 1'b0;
    result.apply = 1'b0;
    result.add_link_delay = 1'b0;
    result.result = RESULT_UNCHANGED;
    result.reason = SATURATE_NONE;
    result.residence = '0;
    result.walk = walk_frame(octets);
    result.correction_in = result.walk.correction;
    result.correction_out = result.walk.correction;

    // Disabled: every octet passes and only tuser marks damage
    if (!settings.enable) return result;

    if (settings.fcs_present) begin
      result.fcs_bad = !fcs_good(octets);
      result.damaged = tuser || result.fcs_bad;
    end

    // Decide
    needed = result.walk.correction_offset + 8 + (settings.fcs_present ? FCS_OCTETS : 0);
    // The corrector decides before the common header is complete, so its length is not asked
    result.apply = settings.enable && result.walk.ptp_any_length &&
        result.walk.message_type <= MSG_PDELAY_RESP &&
        domain_passes(result.walk, settings) && n >= needed &&
        source_corrects(sideband, settings.mode, result.walk.message_type, result.add_link_delay);

    // Add the residence and the link delay, or saturate
    if (result.apply) begin
      result.residence = t_out[47:0] - sideband.ingress_time;
      sum = result.correction_in + 64'(result.residence) +
          (result.add_link_delay ? 64'(link_delay) : 64'h0);
      limit = {1'b0, settings.max_residence, 16'h0};
      if (!sideband.stamp_valid) result.reason = SATURATE_STAMP_INVALID;
      else if (sideband.epoch != epoch) result.reason = SATURATE_EPOCH;
      else if (result.residence > limit) result.reason = SATURATE_RESIDENCE;
      else if (!result.correction_in[63] && sum[63]) result.reason = SATURATE_OVERFLOW;
      result.result = result.reason == SATURATE_NONE ? RESULT_CORRECTED : RESULT_SATURATED;
      result.correction_out = result.reason == SATURATE_NONE ? sum : CORRECTION_SATURATED;
      for (int i = 0; i < 8; i++)
      result.octets[result.walk.correction_offset+i] = result.correction_out[63-8*i-:8];
    end

    // New FCS over the octets as they leave
    if (settings.fcs_present) result.octets = write_fcs(result.octets, result.damaged);
    result.tuser = result.damaged;
    return result;
  endfunction

  // PTP message types beyond the event messages
  localparam bit [3:0] MSG_FOLLOW_UP = 4'h8;
  localparam bit [3:0] MSG_DELAY_RESP = 4'h9;
  localparam bit [3:0] MSG_PDELAY_RESP_FOLLOW_UP = 4'hA;
  localparam bit [3:0] MSG_ANNOUNCE = 4'hB;
  localparam bit [3:0] MSG_SIGNALING = 4'hC;
  localparam bit [3:0] MSG_MANAGEMENT = 4'hD;

  // Destination addresses of PTP over Ethernet
  localparam bit [47:0] PTP_PRIMARY_ADDRESS = 48'h011B_1900_0000;
  localparam bit [47:0] PTP_PEER_ADDRESS = 48'h0180_C200_000E;

  // One Ethernet frame, PTP or other, built field by field
  class dmp_tc_frame;
    bit [47:0] destination = PTP_PRIMARY_ADDRESS;
    bit [47:0] source = 48'h0250_C200_0001;
    bit vlan;
    bit [15:0] vlan_tci = 16'hA005;
    bit hsr;
    bit [15:0] hsr_path_size = 16'h0000;
    bit [15:0] hsr_sequence;
    bit ptp = 1'b1;
    bit [15:0] ethertype = ETHERTYPE_PTP;
    bit [3:0] transport_specific;
    bit [3:0] message_type = MSG_SYNC;
    bit [3:0] version = PTP_VERSION;
    bit [3:0] minor_version = 4'h1;
    bit [7:0] domain;
    bit [15:0] flags;
    bit [63:0] correction;
    bit [79:0] port_identity = 80'h0250_C2FF_FE00_0001_0001;
    bit [15:0] sequence_id;
    bit [7:0] log_interval = 8'h00;
    bit [79:0] timestamp;
    bit [79:0] requesting_port;
    byte unsigned payload[$];
    int min_length = 60;
    int truncate = -1;
    bit fcs = 1'b1;
    bit fcs_corrupt;

    function int body_octets();
      case (message_type)
        MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP: return 10;
        MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_DELAY_RESP, MSG_PDELAY_RESP_FOLLOW_UP: return 20;
        MSG_ANNOUNCE: return 30;
        MSG_MANAGEMENT: return 20;
        default: return 10;
      endcase
    endfunction

    function int message_length();
      return HEADER_OCTETS + body_octets();
    endfunction

    function bit [7:0] control_field();
      case (message_type)
        MSG_SYNC: return 8'h00;
        MSG_DELAY_REQ: return 8'h01;
        MSG_FOLLOW_UP: return 8'h02;
        MSG_DELAY_RESP: return 8'h03;
        default: return 8'h05;
      endcase
    endfunction

    // Octets on the stream, FCS included when fcs is set
    function dmp_tc_octets_t octets();
      dmp_tc_octets_t result;
      for (int i = 5; i >= 0; i--) result.push_back(destination[8*i+:8]);
      for (int i = 5; i >= 0; i--) result.push_back(source[8*i+:8]);
      if (vlan) begin
        result.push_back(TPID_VLAN[15:8]);
        result.push_back(TPID_VLAN[7:0]);
        result.push_back(vlan_tci[15:8]);
        result.push_back(vlan_tci[7:0]);
      end
      if (hsr) begin
        result.push_back(ETHERTYPE_HSR[15:8]);
        result.push_back(ETHERTYPE_HSR[7:0]);
        result.push_back(hsr_path_size[15:8]);
        result.push_back(hsr_path_size[7:0]);
        result.push_back(hsr_sequence[15:8]);
        result.push_back(hsr_sequence[7:0]);
      end
      result.push_back(ethertype[15:8]);
      result.push_back(ethertype[7:0]);
      if (ptp) add_header(result);
      foreach (payload[i]) result.push_back(payload[i]);
      // Pad in signed arithmetic, because FCS_OCTETS is unsigned and min_length may be below it
      while (result.size() < min_length - (fcs ? int'(FCS_OCTETS) : 0)) result.push_back(8'h00);
      if (truncate >= 0) while (result.size() > truncate) void'(result.pop_back());
      if (fcs) begin
        result = append_fcs(result);
        if (fcs_corrupt) result[result.size()-1] ^= 8'h5A;
      end
      return result;
    endfunction

    function void add_header(ref dmp_tc_octets_t result);
      bit [15:0] length = 16'(message_length());
      result.push_back({transport_specific, message_type});
      result.push_back({minor_version, version});
      result.push_back(length[15:8]);
      result.push_back(length[7:0]);
      result.push_back(domain);
      result.push_back(8'h00);
      result.push_back(flags[15:8]);
      result.push_back(flags[7:0]);
      for (int i = 7; i >= 0; i--) result.push_back(correction[8*i+:8]);
      for (int i = 0; i < 4; i++) result.push_back(8'h00);
      for (int i = 9; i >= 0; i--) result.push_back(port_identity[8*i+:8]);
      result.push_back(sequence_id[15:8]);
      result.push_back(sequence_id[7:0]);
      result.push_back(control_field());
      result.push_back(log_interval);
      for (int i = 9; i >= 0; i--) result.push_back(timestamp[8*i+:8]);
      if (body_octets() >= 20)
        for (int i = 9; i >= 0; i--) result.push_back(requesting_port[8*i+:8]);
      if (body_octets() >= 30) for (int i = 0; i < 10; i++) result.push_back(8'(i));
    endfunction

    function dmp_tc_frame clone();
      dmp_tc_frame copy = new();
      copy.destination = destination;
      copy.source = source;
      copy.vlan = vlan;
      copy.vlan_tci = vlan_tci;
      copy.hsr = hsr;
      copy.hsr_path_size = hsr_path_size;
      copy.hsr_sequence = hsr_sequence;
      copy.ptp = ptp;
      copy.ethertype = ethertype;
      copy.transport_specific = transport_specific;
      copy.message_type = message_type;
      copy.version = version;
      copy.minor_version = minor_version;
      copy.domain = domain;
      copy.flags = flags;
      copy.correction = correction;
      copy.port_identity = port_identity;
      copy.sequence_id = sequence_id;
      copy.log_interval = log_interval;
      copy.timestamp = timestamp;
      copy.requesting_port = requesting_port;
      copy.payload = payload;
      copy.min_length = min_length;
      copy.truncate = truncate;
      copy.fcs = fcs;
      copy.fcs_corrupt = fcs_corrupt;
      return copy;
    endfunction
  endclass

  // Errors of the model and of the testbench, a few of each kind printed
  class dmp_tc_report;
    static int errors;
    static int kinds[string];

    static function void error(longint cycle, string text);
      string kind = "";
      for (int i = 0; i < text.len() && kind.len() < 48; i++)
      if (!(text[i] inside {["0" : "9"]})) kind = {kind, text.substr(i, i)};
      errors++;
      kinds[kind]++;
      if (kinds[kind] <= 4) $display("ERROR cycle %0d: %s", cycle, text);
      else if (kinds[kind] == 5)
        $display("ERROR cycle %0d: further errors like this not printed", cycle);
    endfunction
  endclass

  // Inputs and outputs of one cycle, as sampled at its rising edge
  typedef struct {
    longint cycle;
    real time_ps;
    bit rst_n;
    bit [TOD_W-1:0] tod_ns;
    bit [NUM_PORTS-1:0] rx_tvalid;
    bit [NUM_PORTS-1:0][DATA_W-1:0] rx_tdata;
    bit [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep;
    bit [NUM_PORTS-1:0] rx_tlast;
    bit [NUM_PORTS-1:0] rx_tuser;
    bit [NUM_PORTS-1:0][OFFSET_W-1:0] rx_offset;
    bit [NUM_PORTS-1:0] stamp_valid;
    dmp_tc_stamp_t [NUM_PORTS-1:0] stamp;
    bit [NUM_PORTS-1:0] tx_in_tvalid;
    bit [NUM_PORTS-1:0][DATA_W-1:0] tx_in_tdata;
    bit [NUM_PORTS-1:0][KEEP_W-1:0] tx_in_tkeep;
    bit [NUM_PORTS-1:0] tx_in_tlast;
    bit [NUM_PORTS-1:0] tx_in_tuser;
    dmp_tc_sideband_t [NUM_PORTS-1:0] tx_in_sideband;
    bit [NUM_PORTS-1:0] tx_in_tready;
    bit [NUM_PORTS-1:0] tx_out_tvalid;
    bit [NUM_PORTS-1:0][DATA_W-1:0] tx_out_tdata;
    bit [NUM_PORTS-1:0][KEEP_W-1:0] tx_out_tkeep;
    bit [NUM_PORTS-1:0] tx_out_tlast;
    bit [NUM_PORTS-1:0] tx_out_tuser;
    bit [NUM_PORTS-1:0] tx_out_tready;
    bit [NUM_PORTS-1:0][OFFSET_W-1:0] tx_out_offset;
    bit ready;
    bit psel;
    bit penable;
    bit pwrite;
    bit [APB_ADDR_W-1:0] paddr;
    bit [APB_DATA_W-1:0] pwdata;
    bit [3:0] pstrb;
    bit [APB_DATA_W-1:0] prdata;
    bit pready;
    bit pslverr;
    bit irq;
  } dmp_tc_sample_t;

  localparam longint NEVER = 64'sh3FFF_FFFF_FFFF_FFFF;

  // An event whose exact cycle the specification leaves open between two bounds
  class dmp_tc_event;
    longint possible;
    longint certain;
    bit cancelled;

    function new(longint possible, longint certain);
      this.possible  = possible;
      this.certain   = certain;
      this.cancelled = 1'b0;
    endfunction
  endclass

  // Events of one counter or sticky status bit, with the last clear
  class dmp_tc_event_log;
    dmp_tc_event events[$];
    longint cleared_at;
    longint settled;
    bit sticky;

    function new(bit sticky = 1'b0);
      this.sticky = sticky;
      reset();
    endfunction

    function void reset();
      events.delete();
      cleared_at = -1;
      settled = 0;
    endfunction

    function dmp_tc_event note(longint possible, longint certain);
      dmp_tc_event item = new(possible, certain);
      events.push_back(item);
      return item;
    endfunction

    // An event survives the clear when it comes after it; a sticky bit also keeps one in
    // the cycle of the clear
    function bit after_clear(longint cycle);
      return sticky ? cycle >= cleared_at : cycle > cleared_at;
    endfunction

    function void clear(longint at);
      dmp_tc_event kept[$];
      cleared_at = at;
      settled = 0;
      foreach (events[i])
      if (!events[i].cancelled && after_clear(events[i].certain)) kept.push_back(events[i]);
      events = kept;
    endfunction

    // Fold events that are counted for sure into the settled count
    function void prune(longint now);
      dmp_tc_event kept[$];
      foreach (events[i]) begin
        if (events[i].cancelled || !after_clear(events[i].certain)) continue;
        if (after_clear(events[i].possible) && events[i].certain <= now) settled++;
        else kept.push_back(events[i]);
      end
      events = kept;
    endfunction

    // Smallest and largest count that cycle k may show
    function void bounds(longint k, output longint low, output longint high);
      prune(k);
      low  = settled;
      high = settled;
      foreach (events[i]) begin
        if (events[i].cancelled) continue;
        if (after_clear(events[i].possible) && events[i].certain <= k) low++;
        if (events[i].possible <= k && after_clear(events[i].certain)) high++;
      end
    endfunction
  endclass

  // Register file as the model keeps it
  typedef struct packed {
    bit enable;
    bit mode;
    bit fcs_present;
    bit [DOMAIN_W-1:0] domain_number;
    bit domain_filter;
    bit [RESIDENCE_W-1:0] max_residence;
    bit [31:0] step_min;
    bit [31:0] step_max;
    bit [MESSAGE_CLASS_MASK_W-1:0] rx_capture_mask;
    bit [INT_W-1:0] int_mask;
    bit [LEVEL_W-1:0] capture_threshold;
    bit [NUM_PORTS-1:0][LATENCY_W-1:0] rx_latency;
    bit [NUM_PORTS-1:0][LATENCY_W-1:0] tx_latency;
    bit [NUM_PORTS-1:0][LATENCY_W-1:0] link_delay;
  } dmp_tc_model_regs_t;

  function automatic dmp_tc_model_regs_t reset_registers();
    dmp_tc_model_regs_t regs = '0;
    regs.fcs_present = 1'b1;
    regs.max_residence = MAX_RESIDENCE_RESET;
    regs.step_min = TOD_STEP_MIN_RESET;
    regs.step_max = TOD_STEP_MAX_RESET;
    regs.rx_capture_mask = RX_CAPTURE_MASK_RESET;
    regs.capture_threshold = CAPTURE_THRESHOLD_RESET;
    return regs;
  endfunction

  function automatic dmp_tc_config_t settings_of(dmp_tc_model_regs_t regs);
    dmp_tc_config_t settings;
    settings.enable = regs.enable;
    settings.mode = dmp_tc_mode_e'(regs.mode);
    settings.fcs_present = regs.fcs_present;
    settings.domain_filter = regs.domain_filter;
    settings.domain = regs.domain_number;
    settings.max_residence = regs.max_residence;
    settings.rx_capture_mask = regs.rx_capture_mask;
    return settings;
  endfunction

  // Register decode
  typedef enum int {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_RW1C,
    ACCESS_WO
  } dmp_tc_access_e;

  function automatic dmp_tc_access_e register_access(bit [APB_ADDR_W-1:0] address);
    bit [APB_ADDR_W-1:0] offset;
    if (address[1:0] != 2'b00) return ACCESS_NONE;
    if (address >= REG_PORT_BASE) begin
      if (address >= REG_PORT_BASE + REG_PORT_STRIDE * NUM_PORTS) return ACCESS_NONE;
      offset = (address - REG_PORT_BASE) % REG_PORT_STRIDE;
      case (offset)
        REG_PORT_RX_LATENCY, REG_PORT_TX_LATENCY, REG_PORT_LINK_DELAY: return ACCESS_RW;
        REG_PORT_CNT_CORRECTED, REG_PORT_CNT_UNCHANGED, REG_PORT_CNT_SATURATED,
            REG_PORT_CNT_RESET_DROP, REG_PORT_CNT_DAMAGED:
        return ACCESS_RO;
        default: return ACCESS_NONE;
      endcase
    end
    case (address)
      REG_ID, REG_TOD_STEP_COUNT, REG_TOD_EPOCH, REG_CAPTURE_LEVEL, REG_CAPTURE_DROP_COUNT,
          REG_CAPTURE_WORD0, REG_CAPTURE_WORD1, REG_CAPTURE_WORD2, REG_CAPTURE_WORD3:
      return ACCESS_RO;
      REG_CTRL, REG_DOMAIN, REG_MAX_RESIDENCE, REG_TOD_STEP_MIN, REG_TOD_STEP_MAX,
          REG_RX_CAPTURE_MASK, REG_INT_MASK, REG_CAPTURE_THRESHOLD:
      return ACCESS_RW;
      REG_INT_STATUS: return ACCESS_RW1C;
      REG_COMMAND: return ACCESS_WO;
      default: return ACCESS_NONE;
    endcase
  endfunction

  function automatic bit access_error(bit write, bit [APB_ADDR_W-1:0] address, bit [3:0] strobe);
    dmp_tc_access_e access = register_access(address);
    if (access == ACCESS_NONE) return 1'b1;
    if (write && access == ACCESS_RO) return 1'b1;
    if (write && strobe != 4'hF) return 1'b1;
    return 1'b0;
  endfunction

  // A frame entering a corrector
  class dmp_tc_model_frame;
    int port;
    longint first_cycle;
    longint last_cycle;
    dmp_tc_sideband_t sideband;
    dmp_tc_config_t settings;
    bit [LATENCY_W-1:0] tx_latency;
    bit [LATENCY_W-1:0] link_delay;
    dmp_tc_octets_t octets;
    bit [KEEP_W-1:0] keeps[$];
    bit tuser;
    bit complete;
    dmp_tc_event provisional[5];
  endclass

  // The same frame leaving on tx_out
  class dmp_tc_model_output;
    dmp_tc_model_frame source;
    longint accept_cycle;
    longint last_cycle;
    bit [TOD_W-1:0] tod;
    bit [EPOCH_W-1:0] epoch;
    bit offset_known;
    bit [OFFSET_W-1:0] offset;
    dmp_tc_octets_t octets;
    bit [KEEP_W-1:0] keeps[$];
    bit tusers[$];
    bit complete;
  endclass

  // Outcome of one frame for the testbench's own checks
  class dmp_tc_frame_result;
    int port;
    longint in_first_cycle;
    longint out_first_cycle;
    longint out_last_cycle;
    bit [WIRE_TIME_W-1:0] t_out;
    bit [EPOCH_W-1:0] epoch;
    bit [LATENCY_W-1:0] link_delay;
    dmp_tc_sideband_t sideband;
    dmp_tc_config_t settings;
    dmp_tc_octets_t in_octets;
    dmp_tc_octets_t out_octets;
    bit out_tuser;
    dmp_tc_correction_t expected;
    bit matched;
  endclass

  // Receive stamper state of one tap
  typedef struct {
    bit armed;
    int idle_run;
    bit in_frame;
    bit valid;
    bit [EPOCH_W-1:0] epoch;
    bit [WIRE_TIME_W-1:0] t_in;
    dmp_tc_config_t settings;
    bit tuser;
    longint first_cycle;
  } dmp_tc_tap_state_t;

  typedef struct {
    longint due;
    dmp_tc_stamp_t stamp;
    bit record_valid;
    dmp_tc_record_t record;
    longint first_cycle;
  } dmp_tc_stamp_expect_t;

  typedef struct {
    longint due;
    int source;
    dmp_tc_record_t record;
  } dmp_tc_offer_t;

  typedef struct {
    bit valid;
    longint offered;
    dmp_tc_record_t record;
  } dmp_tc_slot_t;

  typedef struct {
    longint entered;
    dmp_tc_record_t record;
  } dmp_tc_entry_t;

  function automatic string record_text(dmp_tc_record_t record);
    return $sformatf(
        "%s port %0d type %0d domain %0d seq %0d tag %0d time %h",
        record.direction == DIRECTION_TX ? "tx" : "rx",
        record.port,
        record.message_type,
        record.domain,
        record.sequence_id,
        record.host_tag,
        record.wire_time
    );
  endfunction

  // Cycle-by-cycle model of the whole engine, fed with samples of its ports
  class dmp_tc_model;
    localparam int RESET_DROP_WINDOW = 3;
    localparam int CAPTURE_DROP_WINDOW = 3;
    localparam int STEP_WINDOW = 3;
    localparam int FRAME_STATUS_WINDOW = 3;
    localparam int FRAME_COUNT_DELAY = 3;
    localparam int READ_DELAY = 4;

    // Reset and time
    bit in_reset;
    longint high_since;
    longint ready_cycle;
    bit seen_reset;
    longint cycle;
    dmp_tc_model_regs_t regs;
    bit write_pending;
    bit [APB_ADDR_W-1:0] write_address;
    bit [APB_DATA_W-1:0] write_data;
    bit [TOD_W-1:0] tod_previous;
    bit [EPOCH_W-1:0] epoch;
    bit [EPOCH_W-1:0] epoch_history[$];
    int steps_seen;

    // Receive taps
    dmp_tc_tap_state_t taps[NUM_PORTS];
    dmp_tc_octets_t tap_octets[NUM_PORTS];
    dmp_tc_stamp_expect_t stamps_due[NUM_PORTS][$];
    int stamps_checked;
    int stamps_valid;
    int stamp_latency_min;
    int stamp_latency_max;

    // Correctors
    bit dropping[NUM_PORTS];
    bit abort_expected[NUM_PORTS];
    dmp_tc_model_frame in_frames[NUM_PORTS][$];
    dmp_tc_model_frame in_current[NUM_PORTS];
    dmp_tc_model_output out_current[NUM_PORTS];
    dmp_tc_model_output out_done[NUM_PORTS][$];
    dmp_tc_frame_result results[$];
    int frames_checked;
    int frames_matched;
    int frames_corrected;
    int frames_saturated;
    int frames_damaged;
    int fragments_dropped;
    int aborts_seen;

    // Latency of each beat from tx_in to tx_out
    longint in_beats[NUM_PORTS][$];
    longint head_offered[NUM_PORTS];
    int latency_min;
    int latency_max;
    longint latency_beats;

    // Capture queue
    dmp_tc_offer_t offers[$];
    dmp_tc_slot_t slots[NUM_SOURCES];
    dmp_tc_entry_t queue[$];
    int records_entered;
    int records_dropped;
    int records_read;

    // Counters and sticky status bits
    dmp_tc_event_log corrected[NUM_PORTS];
    dmp_tc_event_log unchanged[NUM_PORTS];
    dmp_tc_event_log saturated[NUM_PORTS];
    dmp_tc_event_log reset_drop[NUM_PORTS];
    dmp_tc_event_log damaged[NUM_PORTS];
    dmp_tc_event_log step_count;
    dmp_tc_event_log drop_count;
    dmp_tc_event_log status[INT_W];
    bit irq_known;
    bit irq_expected;
    bit [INT_W-1:0] irq_mask;
    int irq_level;
    int irq_entered;
    int irq_offered;
    longint irq_last_entry;
    longint last_pop = -1;
    int irq_threshold;
    int reads_checked;
    int irq_checks;
    longint tready_checks;

    function new();
      for (int p = 0; p < NUM_PORTS; p++) begin
        corrected[p]  = new();
        unchanged[p]  = new();
        saturated[p]  = new();
        reset_drop[p] = new();
        damaged[p]    = new();
      end
      step_count = new();
      drop_count = new();
      for (int i = 0; i < INT_W; i++) status[i] = new(1'b1);
      in_reset = 1'b1;
      high_since = -1;
      ready_cycle = NEVER;
      clear_latency();
      stamp_latency_min = 1 << 30;
      stamp_latency_max = -1;
    endfunction

    function void error(string text);
      dmp_tc_report::error(cycle, text);
    endfunction

    function void clear_latency();
      latency_min   = 1 << 30;
      latency_max   = -1;
      latency_beats = 0;
    endfunction

    function bit out_of_reset();
      return !in_reset && cycle >= ready_cycle;
    endfunction

    // Everything in flight is lost
    function void lose_state();
      regs = reset_registers();
      write_pending = 1'b0;
      epoch = '0;
      epoch_history.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        taps[p] = '{default: 0};
        tap_octets[p].delete();
        stamps_due[p].delete();
        dropping[p] = 1'b1;
        abort_expected[p] = 1'b1;
        in_frames[p].delete();
        in_current[p]  = null;
        out_current[p] = null;
        out_done[p].delete();
        in_beats[p].delete();
        head_offered[p] = -1;
        corrected[p].reset();
        unchanged[p].reset();
        saturated[p].reset();
        reset_drop[p].reset();
        damaged[p].reset();
      end
      offers.delete();
      foreach (slots[i]) slots[i].valid = 1'b0;
      queue.delete();
      step_count.reset();
      drop_count.reset();
      for (int i = 0; i < INT_W; i++) status[i].reset();
      irq_known = 1'b1;
      irq_expected = 1'b0;
    endfunction

    // One cycle
    function void step(dmp_tc_sample_t sample);
      cycle = sample.cycle;

      // Reset and the two synchronizer cycles
      if (!sample.rst_n) begin
        if (!in_reset) $display("[%0d] model: reset asserted", cycle);
        in_reset = 1'b1;
        seen_reset = 1'b1;
        high_since = -1;
        ready_cycle = NEVER;
        lose_state();

        // Skip the first edge: when the reset synchronizer starts at 0 its output never falls,
        // so simulation resets the engine's flops only at that edge
        if (cycle > 0) check_quiet(sample);
        return;
      end
      if (in_reset) begin
        if (high_since < 0) begin
          high_since  = cycle;
          ready_cycle = cycle + RESET_SYNC_CYCLES;
        end
        if (cycle < ready_cycle) begin
          check_quiet(sample);
          return;
        end
        in_reset = 1'b0;
        lose_state();
        $display("[%0d] model: first cycle after reset", cycle);
      end
      if (!sample.ready) error("ready is low out of reset");

      // Register write of the previous cycle
      if (write_pending) apply_write();
      write_pending = 1'b0;

      // Epoch
      if (cycle > ready_cycle && tod_step(
              tod_previous, sample.tod_ns, regs.step_min, regs.step_max
          )) begin
        epoch++;
        steps_seen++;
        void'(step_count.note(cycle, cycle + STEP_WINDOW));
        void'(status[INT_TOD_STEP].note(cycle, cycle + STEP_WINDOW));
      end
      tod_previous = sample.tod_ns;
      epoch_history.push_back(epoch);
      if (epoch_history.size() > STEP_WINDOW + 1) void'(epoch_history.pop_front());

      // First cycle after reset
      if (cycle == ready_cycle) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!sample.tx_in_tready[p])
            error($sformatf("tx_in_tready[%0d] is low in the first cycle after reset", p));
          if (!sample.tx_out_tvalid[p])
            error($sformatf("tx_out[%0d] offers no abort beat in the first cycle after reset", p));
        end
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        tap_step(sample, p);
        room_step(sample, p);
        tx_in_step(sample, p);
        tx_out_step(sample, p);
      end
      capture_step();
      apb_step(sample);
      irq_step(sample);
    endfunction

    // Outputs held low in reset
    function void check_quiet(dmp_tc_sample_t sample);
      if (sample.ready) error("ready is high in reset");
      if (sample.tx_in_tready != 0) error("tx_in_tready is high in reset");
      if (sample.tx_out_tvalid != 0) error("tx_out_tvalid is high in reset");
      if (sample.stamp_valid != 0) error("stamp_valid is high in reset");
      if (sample.pready) error("pready is high in reset");
      if (sample.irq) error("irq is high in reset");
    endfunction

    // Receive tap and its stamps
    function void tap_step(dmp_tc_sample_t sample, int p);
      dmp_tc_stamp_expect_t due_stamp;
      bit expected_now = 1'b0;

      if (sample.rx_tvalid[p]) begin
        if (!taps[p].in_frame) begin
          taps[p].in_frame = 1'b1;
          taps[p].valid = taps[p].armed;
          taps[p].armed = 1'b0;
          taps[p].epoch = epoch;
          taps[p].t_in = ingress_wire_time(sample.tod_ns, regs.rx_latency[p], sample.rx_offset[p]);
          taps[p].settings = settings_of(regs);
          taps[p].tuser = 1'b0;
          taps[p].first_cycle = cycle;
          tap_octets[p].delete();
        end
        tap_octets[p].push_back(sample.rx_tdata[p][7:0]);
        if (sample.rx_tkeep[p][1]) tap_octets[p].push_back(sample.rx_tdata[p][15:8]);
        taps[p].tuser |= sample.rx_tuser[p];
        taps[p].idle_run = 0;
        if (sample.rx_tlast[p]) begin
          finish_tap_frame(p);
          taps[p].in_frame = 1'b0;
          taps[p].armed = 1'b1;
        end
      end else begin
        taps[p].idle_run++;
        if (taps[p].idle_run >= ARM_IDLE_CYCLES) taps[p].armed = 1'b1;
      end

      // Stamp due in this cycle
      if (stamps_due[p].size() != 0 && stamps_due[p][0].due == cycle) begin
        due_stamp = stamps_due[p].pop_front();
        expected_now = 1'b1;
      end
      if (expected_now) begin
        stamps_checked++;
        if (!sample.stamp_valid[p])
          error($sformatf("port %0d: no stamp in the cycle %0d after tlast", p, STAMP_LATENCY));
        else if (sample.stamp[p] != due_stamp.stamp)
          error($sformatf(
                "port %0d: stamp %h, the model has %h (valid %0d epoch %0d time %h class %0d type %0d)",
                p,
                sample.stamp[p],
                due_stamp.stamp,
                due_stamp.stamp.valid,
                due_stamp.stamp.epoch,
                due_stamp.stamp.ingress_time,
                due_stamp.stamp.msg_class,
                due_stamp.stamp.message_type
                ));
        if (sample.stamp_valid[p]) begin
          stamp_latency_min = STAMP_LATENCY < stamp_latency_min ? STAMP_LATENCY : stamp_latency_min;
          stamp_latency_max = STAMP_LATENCY > stamp_latency_max ? STAMP_LATENCY : stamp_latency_max;
          if (due_stamp.stamp.valid) stamps_valid++;
        end
        if (due_stamp.record_valid) offer(p, due_stamp.record);
      end else begin
        if (sample.stamp_valid[p]) begin
          error($sformatf("port %0d: stamp_valid with no tlast %0d cycles before", p, STAMP_LATENCY
                ));
          stamp_latency_max = 1 << 20;
        end
        if (sample.stamp[p] != '0)
          error($sformatf("port %0d: stamp not zero while stamp_valid is low", p));
      end
    endfunction

    function void finish_tap_frame(int p);
      dmp_tc_stamp_expect_t due_stamp;
      dmp_tc_walk_t walk = walk_frame(tap_octets[p]);
      dmp_tc_config_t settings = taps[p].settings;
      due_stamp.due = cycle + STAMP_LATENCY;
      due_stamp.first_cycle = taps[p].first_cycle;
      due_stamp.stamp = '0;
      due_stamp.record_valid = 1'b0;
      due_stamp.record = '0;
      if (taps[p].valid) begin
        due_stamp.stamp.valid = 1'b1;
        due_stamp.stamp.epoch = taps[p].epoch;
        due_stamp.stamp.ingress_time = taps[p].t_in[47:0];
        due_stamp.stamp.msg_class = walk.msg_class;
        due_stamp.stamp.message_type = walk.ptp ? walk.message_type : 4'h0;
        due_stamp.record_valid = settings.enable && walk.ptp && walk.msg_class == CLASS_EVENT &&
            !taps[p].tuser && domain_passes(walk, settings) &&
            settings.rx_capture_mask[walk.message_type[1:0]];
        due_stamp.record.direction = DIRECTION_RX;
        due_stamp.record.port = PORT_W'(p);
        due_stamp.record.message_type = walk.message_type;
        due_stamp.record.domain = walk.domain;
        due_stamp.record.sequence_id = walk.sequence_id;
        due_stamp.record.host_tag = '0;
        due_stamp.record.wire_time = taps[p].t_in;
      end
      stamps_due[p].push_back(due_stamp);
    endfunction

    // tx_in_tready is high exactly while the delay line has room for another beat
    function void room_step(dmp_tc_sample_t sample, int p);
      bit room = in_beats[p].size() < DELAY_LINE_BEATS;
      tready_checks++;
      if (sample.tx_in_tready[p] != room)
        error($sformatf(
              "tx_in_tready[%0d] is %0d with %0d beats in the delay line",
              p,
              sample.tx_in_tready[p],
              in_beats[p].size()
              ));
    endfunction

    // Transmit input of one corrector
    function void tx_in_step(dmp_tc_sample_t sample, int p);
      dmp_tc_model_frame frame;
      dmp_tc_sideband_t  sideband = sample.tx_in_sideband[p];
      if (!(sample.tx_in_tvalid[p] && sample.tx_in_tready[p])) return;

      // Fragments after reset
      if (dropping[p]) begin
        if (!sideband.start) begin
          if (sample.tx_in_tlast[p]) begin
            fragments_dropped++;
            void'(reset_drop[p].note(cycle, cycle + RESET_DROP_WINDOW));
            void'(status[INT_RESET_DROP].note(cycle, cycle + RESET_DROP_WINDOW));
          end
          return;
        end
        dropping[p] = 1'b0;
      end

      if (sideband.start) begin
        if (in_current[p] != null) error($sformatf("tx_in[%0d]: start bit inside a frame", p));
        frame = new();
        frame.port = p;
        frame.first_cycle = cycle;
        frame.sideband = sideband;
        frame.settings = settings_of(regs);
        frame.tx_latency = regs.tx_latency[p];
        frame.link_delay = sideband.ingress_port < SOURCE_PORT_W'(NUM_PORTS) ?
            regs.link_delay[sideband.ingress_port[PORT_W-1:0]] : '0;
        frame.provisional[0] = corrected[p].note(cycle, NEVER);
        frame.provisional[1] = unchanged[p].note(cycle, NEVER);
        frame.provisional[2] = saturated[p].note(cycle, NEVER);
        frame.provisional[3] = damaged[p].note(cycle, NEVER);
        frame.provisional[4] = status[INT_SATURATED].note(cycle, NEVER);
        in_current[p] = frame;
        in_frames[p].push_back(frame);
      end else if (in_current[p] == null) begin
        error($sformatf("tx_in[%0d]: beat outside a frame without the start bit", p));
        return;
      end
      frame = in_current[p];
      frame.octets.push_back(sample.tx_in_tdata[p][7:0]);
      if (sample.tx_in_tkeep[p][1]) frame.octets.push_back(sample.tx_in_tdata[p][15:8]);
      frame.keeps.push_back(sample.tx_in_tkeep[p]);
      frame.tuser |= sample.tx_in_tuser[p];
      in_beats[p].push_back(cycle);
      if (sample.tx_in_tlast[p]) begin
        frame.complete = 1'b1;
        frame.last_cycle = cycle;
        in_current[p] = null;
      end
    endfunction

    // Transmit output of one corrector
    function void tx_out_step(dmp_tc_sample_t sample, int p);
      dmp_tc_model_output out;
      bit null_beat = sample.tx_out_tkeep[p] == 2'b00 && sample.tx_out_tlast[p] &&
          sample.tx_out_tuser[p];

      // Offset of a first beat taken three cycles ago
      if (out_current[p] != null && !out_current[p].offset_known &&
          out_current[p].accept_cycle + TX_OFFSET_DELAY == cycle) begin
        out_current[p].offset_known = 1'b1;
        out_current[p].offset = sample.tx_out_offset[p];
      end
      foreach (out_done[p][i])
      if (!out_done[p][i].offset_known && out_done[p][i].accept_cycle + TX_OFFSET_DELAY == cycle)
      begin
        out_done[p][i].offset_known = 1'b1;
        out_done[p][i].offset = sample.tx_out_offset[p];
      end

      // Beat latency
      if (sample.tx_out_tvalid[p] && !abort_expected[p] && head_offered[p] < 0)
        head_offered[p] = cycle;

      if (abort_expected[p]) begin
        if (!sample.tx_out_tvalid[p])
          error($sformatf("tx_out[%0d]: abort beat withdrawn before the MAC took it", p));
        else if (!null_beat)
          error($sformatf("tx_out[%0d]: first beat after reset is not a null abort beat", p));
        if (sample.tx_out_tvalid[p] && sample.tx_out_tready[p]) begin
          abort_expected[p] = 1'b0;
          aborts_seen++;
        end
        finish_outputs(p);
        return;
      end

      if (sample.tx_out_tvalid[p] && sample.tx_out_tready[p]) begin
        if (in_beats[p].size() == 0) error($sformatf("tx_out[%0d]: beat that never came in", p));
        else begin
          int latency = int'(head_offered[p] - in_beats[p].pop_front());
          latency_min = latency < latency_min ? latency : latency_min;
          latency_max = latency > latency_max ? latency : latency_max;
          latency_beats++;
        end
        head_offered[p] = -1;
        if (out_current[p] == null) begin
          if (in_frames[p].size() == 0) begin
            error($sformatf("tx_out[%0d]: frame that never came in", p));
            finish_outputs(p);
            return;
          end
          out = new();
          out.source = in_frames[p].pop_front();
          out.accept_cycle = cycle;
          out.tod = sample.tod_ns;
          out.epoch = epoch;
          out_current[p] = out;
        end
        out = out_current[p];
        out.octets.push_back(sample.tx_out_tdata[p][7:0]);
        if (sample.tx_out_tkeep[p][1]) out.octets.push_back(sample.tx_out_tdata[p][15:8]);
        out.keeps.push_back(sample.tx_out_tkeep[p]);
        out.tusers.push_back(sample.tx_out_tuser[p]);
        if (sample.tx_out_tlast[p]) begin
          out.complete   = 1'b1;
          out.last_cycle = cycle;
          out_done[p].push_back(out);
          out_current[p] = null;
        end
      end
      finish_outputs(p);
    endfunction

    // Compare every finished frame whose offset has come
    function void finish_outputs(int p);
      while (out_done[p].size() != 0 && out_done[p][0].offset_known) begin
        dmp_tc_model_output out = out_done[p].pop_front();
        compare_frame(p, out);
      end
    endfunction

    function void compare_frame(int p, dmp_tc_model_output out);
      dmp_tc_model_frame frame = out.source;
      dmp_tc_frame_result result = new();
      bit [WIRE_TIME_W-1:0] t_out = egress_wire_time(out.tod, frame.tx_latency, out.offset);
      dmp_tc_correction_t expected = correct_frame(
          frame.octets,
          frame.tuser,
          frame.sideband,
          frame.settings,
          frame.link_delay,
          t_out,
          out.epoch
      );
      longint certain = out.last_cycle + 1;

      // A read with its access phase 3 cycles after the tlast beat left is the first to show
      // the frame in its counter
      longint count_certain = out.last_cycle + FRAME_COUNT_DELAY;

      // SATURATED and DAMAGED are sticky bits, which show an event at most 3 cycles after it,
      // the event being the tlast beat leaving
      longint status_certain = out.last_cycle + FRAME_STATUS_WINDOW;
      bit good = 1'b1;
      dmp_tc_record_t record;

      // Octets, keeps and tuser
      if (!frame.complete) begin
        error($sformatf("tx_out[%0d]: frame left before its tlast came in", p));
        good = 1'b0;
      end
      if (out.keeps.size() != frame.keeps.size()) begin
        error($sformatf(
              "tx_out[%0d]: frame of %0d beats left as %0d beats",
              p,
              frame.keeps.size(),
              out.keeps.size()
              ));
        good = 1'b0;
      end else begin
        foreach (out.keeps[i])
        if (out.keeps[i] != frame.keeps[i]) begin
          error($sformatf(
                "tx_out[%0d]: beat %0d tkeep %b, came in as %b", p, i, out.keeps[i], frame.keeps[i]
                ));
          good = 1'b0;
          break;
        end
      end
      if (good) begin
        foreach (expected.octets[i])
        if (out.octets[i] != expected.octets[i]) begin
          error($sformatf(
                "tx_out[%0d]: octet %0d is %h, the model has %h (%s, correction %h, residence %h)",
                p,
                i,
                out.octets[i],
                expected.octets[i],
                expected.result.name(),
                expected.correction_out,
                expected.residence
                ));
          good = 1'b0;
          break;
        end
      end
      foreach (out.tusers[i]) begin
        bit want = i == out.tusers.size() - 1 ? expected.tuser : 1'b0;
        if (out.tusers[i] != want) begin
          error($sformatf(
                "tx_out[%0d]: tuser %0d on beat %0d of %0d, the model has %0d",
                p,
                out.tusers[i],
                i,
                out.tusers.size(),
                want
                ));
          good = 1'b0;
          break;
        end
      end
      frames_checked++;
      frames_matched += good;
      if (expected.result == RESULT_CORRECTED) frames_corrected++;
      if (expected.result == RESULT_SATURATED) frames_saturated++;
      if (expected.tuser) frames_damaged++;

      // Counter events
      frame.provisional[0].cancelled = expected.result != RESULT_CORRECTED;
      frame.provisional[1].cancelled = expected.result != RESULT_UNCHANGED;
      frame.provisional[2].cancelled = expected.result != RESULT_SATURATED;
      frame.provisional[3].cancelled = !expected.tuser;
      frame.provisional[4].cancelled = expected.result != RESULT_SATURATED;
      foreach (frame.provisional[i]) frame.provisional[i].certain = count_certain;
      frame.provisional[4].certain = status_certain;
      if (expected.tuser) void'(status[INT_DAMAGED].note(frame.first_cycle, status_certain));

      // Transmit record
      if (frame.settings.enable && frame.sideband.ingress_port == HOST_PORT &&
          frame.sideband.capture && expected.walk.ptp) begin
        record.direction = DIRECTION_TX;
        record.port = PORT_W'(p);
        record.message_type = expected.walk.message_type;
        record.domain = expected.walk.domain;
        record.sequence_id = expected.walk.sequence_id;
        record.host_tag = frame.sideband.host_tag;
        record.wire_time = t_out;
        offers.push_back('{due: certain > cycle ? certain : cycle, source: NUM_PORTS + p,
                         record: record});
      end

      result.port = p;
      result.in_first_cycle = frame.first_cycle;
      result.out_first_cycle = out.accept_cycle;
      result.out_last_cycle = out.last_cycle;
      result.t_out = t_out;
      result.epoch = out.epoch;
      result.link_delay = frame.link_delay;
      result.sideband = frame.sideband;
      result.settings = frame.settings;
      result.in_octets = frame.octets;
      result.out_octets = out.octets;
      result.out_tuser = out.tusers.size() != 0 ? out.tusers[out.tusers.size()-1] : 1'b0;
      result.expected = expected;
      result.matched = good;
      results.push_back(result);
    endfunction

    // Capture queue
    function void offer(int source, dmp_tc_record_t record);
      if (slots[source].valid) begin
        records_dropped++;
        void'(drop_count.note(cycle, cycle + CAPTURE_DROP_WINDOW));
        void'(status[INT_CAPTURE_DROP].note(cycle, cycle + CAPTURE_DROP_WINDOW));
        return;
      end
      slots[source] = '{valid: 1'b1, offered: cycle, record: record};
    endfunction

    function void capture_step();
      int source;
      dmp_tc_offer_t kept[$];
      foreach (offers[i]) begin
        if (offers[i].due <= cycle) offer(offers[i].source, offers[i].record);
        else kept.push_back(offers[i]);
      end
      offers = kept;
      source = int'((cycle - ready_cycle) % NUM_SOURCES);
      if (slots[source].valid && slots[source].offered <= cycle) begin
        slots[source].valid = 1'b0;
        if (queue.size() >= CAPTURE_DEPTH) begin
          records_dropped++;
          void'(drop_count.note(cycle, cycle + CAPTURE_DROP_WINDOW));
          void'(status[INT_CAPTURE_DROP].note(cycle, cycle + CAPTURE_DROP_WINDOW));
        end else begin
          queue.push_back('{entered: cycle, record: slots[source].record});
          records_entered++;
        end
      end
    endfunction

    function int capture_level();
      int level = 0;
      foreach (queue[i]) if (queue[i].entered + READ_DELAY <= cycle) level++;
      return level;
    endfunction

    // Records that have entered the queue, readable or not yet
    function int entered_level();
      return queue.size();
    endfunction

    // The level bit compares CAPTURE_LEVEL, as a read in this cycle sees it, with the threshold
    function int level_status();
      if (regs.capture_threshold == 0) return 0;
      return int'(capture_level() >= int'(regs.capture_threshold));
    endfunction

    // Registers
    function void apply_write();
      bit [APB_ADDR_W-1:0] offset;
      int p;
      if (write_address >= REG_PORT_BASE) begin
        p = int'((write_address - REG_PORT_BASE) / REG_PORT_STRIDE);
        offset = (write_address - REG_PORT_BASE) % REG_PORT_STRIDE;
        case (offset)
          REG_PORT_RX_LATENCY: regs.rx_latency[p] = write_data;
          REG_PORT_TX_LATENCY: regs.tx_latency[p] = write_data;
          REG_PORT_LINK_DELAY: regs.link_delay[p] = write_data;
          default: ;
        endcase
        return;
      end
      case (write_address)
        REG_CTRL: {regs.fcs_present, regs.mode, regs.enable} = write_data[2:0];
        REG_DOMAIN: {regs.domain_filter, regs.domain_number} = write_data[8:0];
        REG_MAX_RESIDENCE: regs.max_residence = write_data[30:0];
        REG_TOD_STEP_MIN: regs.step_min = write_data;
        REG_TOD_STEP_MAX: regs.step_max = write_data;
        REG_RX_CAPTURE_MASK: regs.rx_capture_mask = write_data[3:0];
        REG_INT_MASK: regs.int_mask = write_data[INT_W-1:0];
        REG_CAPTURE_THRESHOLD: regs.capture_threshold = write_data[LEVEL_W-1:0];
        REG_INT_STATUS: for (int i = 1; i < INT_W; i++) if (write_data[i]) status[i].clear(cycle);
        REG_COMMAND: begin
          if (write_data[COMMAND_CLEAR_COUNTERS]) begin
            for (int q = 0; q < NUM_PORTS; q++) begin
              corrected[q].clear(cycle);
              unchanged[q].clear(cycle);
              saturated[q].clear(cycle);
              reset_drop[q].clear(cycle);
              damaged[q].clear(cycle);
            end
            step_count.clear(cycle);
            drop_count.clear(cycle);
          end
          // A pop removes the record that a read in its access phase, the cycle before,
          // would show, and does nothing while none is readable
          if (write_data[COMMAND_CAPTURE_POP] && queue.size() != 0 &&
              queue[0].entered + READ_DELAY <= cycle - 1) begin
            void'(queue.pop_front());
            last_pop = cycle;
          end
        end
        default: ;
      endcase
    endfunction

    // Status bit i: 1 known set, 0 known clear, -1 open
    function int status_bit(int i);
      longint low, high;
      if (i == INT_CAPTURE_LEVEL) return level_status();
      status[i].bounds(cycle, low, high);
      if (low > 0) return 1;
      if (high == 0) return 0;
      return -1;
    endfunction

    function void check_range(string name, bit [31:0] value, dmp_tc_event_log log);
      longint low, high;
      log.bounds(cycle, low, high);
      if (longint'(value) < low || longint'(value) > high)
        if (low == high) error($sformatf("%s reads %0d, the model has %0d", name, value, low));
        else error($sformatf("%s reads %0d, the model allows %0d to %0d", name, value, low, high));
    endfunction

    function void check_value(string name, bit [31:0] value, bit [31:0] expected);
      if (value != expected)
        error($sformatf("%s reads 0x%08h, the model has 0x%08h", name, value, expected));
    endfunction

    function void check_read(bit [APB_ADDR_W-1:0] address, bit [31:0] value);
      int p;
      bit [APB_ADDR_W-1:0] offset;
      bit [31:0] expected;
      dmp_tc_record_t record;
      bit readable;
      reads_checked++;
      if (address >= REG_PORT_BASE) begin
        p = int'((address - REG_PORT_BASE) / REG_PORT_STRIDE);
        offset = (address - REG_PORT_BASE) % REG_PORT_STRIDE;
        case (offset)
          REG_PORT_RX_LATENCY:
          check_value($sformatf("RX_LATENCY[%0d]", p), value, regs.rx_latency[p]);
          REG_PORT_TX_LATENCY:
          check_value($sformatf("TX_LATENCY[%0d]", p), value, regs.tx_latency[p]);
          REG_PORT_LINK_DELAY:
          check_value($sformatf("LINK_DELAY[%0d]", p), value, regs.link_delay[p]);
          REG_PORT_CNT_CORRECTED:
          check_range($sformatf("CNT_CORRECTED[%0d]", p), value, corrected[p]);
          REG_PORT_CNT_UNCHANGED:
          check_range($sformatf("CNT_UNCHANGED[%0d]", p), value, unchanged[p]);
          REG_PORT_CNT_SATURATED:
          check_range($sformatf("CNT_SATURATED[%0d]", p), value, saturated[p]);
          REG_PORT_CNT_RESET_DROP:
          check_range($sformatf("CNT_RESET_DROP[%0d]", p), value, reset_drop[p]);
          REG_PORT_CNT_DAMAGED: check_range($sformatf("CNT_DAMAGED[%0d]", p), value, damaged[p]);
          default: ;
        endcase
        return;
      end
      readable = queue.size() != 0 && queue[0].entered + READ_DELAY <= cycle;
      record   = readable ? queue[0].record : '0;
      case (address)
        REG_ID: check_value("ID", value, ID_VALUE);
        REG_CTRL: check_value("CTRL", value, {29'h0, regs.fcs_present, regs.mode, regs.enable});
        REG_DOMAIN: check_value("DOMAIN", value, {23'h0, regs.domain_filter, regs.domain_number});
        REG_MAX_RESIDENCE: check_value("MAX_RESIDENCE", value, {1'b0, regs.max_residence});
        REG_TOD_STEP_MIN: check_value("TOD_STEP_MIN", value, regs.step_min);
        REG_TOD_STEP_MAX: check_value("TOD_STEP_MAX", value, regs.step_max);
        REG_TOD_STEP_COUNT: check_range("TOD_STEP_COUNT", value, step_count);
        REG_TOD_EPOCH: begin
          bit found = 1'b0;
          foreach (epoch_history[i]) found |= value == 32'(epoch_history[i]);
          if (!found) error($sformatf("TOD_EPOCH reads %0d, the model has %0d", value, epoch));
        end
        REG_RX_CAPTURE_MASK: check_value("RX_CAPTURE_MASK", value, {28'h0, regs.rx_capture_mask});
        REG_INT_STATUS: begin
          for (int i = 0; i < INT_W; i++) begin
            int known = status_bit(i);
            if (known >= 0 && value[i] != known[0])
              error($sformatf("INT_STATUS bit %0d reads %0d, the model has %0d", i, value[i], known
                    ));
          end
          if (value[31:INT_W] != 0)
            error($sformatf("INT_STATUS reads 0x%08h with unused bits set", value));
        end
        REG_INT_MASK: check_value("INT_MASK", value, {26'h0, regs.int_mask});
        REG_CAPTURE_LEVEL: check_value("CAPTURE_LEVEL", value, 32'(capture_level()));
        REG_CAPTURE_THRESHOLD:
        check_value("CAPTURE_THRESHOLD", value, {21'h0, regs.capture_threshold});
        REG_CAPTURE_DROP_COUNT: check_range("CAPTURE_DROP_COUNT", value, drop_count);
        REG_COMMAND: check_value("COMMAND", value, 32'h0);
        REG_CAPTURE_WORD0:
        if (readable || queue.size() == 0)
          check_value("CAPTURE_WORD0", value, record.wire_time[31:0]);
        REG_CAPTURE_WORD1:
        if (readable || queue.size() == 0)
          check_value("CAPTURE_WORD1", value, record.wire_time[63:32]);
        REG_CAPTURE_WORD2:
        if (readable || queue.size() == 0)
          check_value("CAPTURE_WORD2", value, {record.host_tag, record.domain, record.sequence_id});
        REG_CAPTURE_WORD3: begin
          if (!readable) begin
            if (queue.size() == 0) check_value("CAPTURE_WORD3", value, 32'h0);
            else if (value[31]) error("CAPTURE_WORD3.VALID is set before a record is readable");
          end else begin
            check_value("CAPTURE_WORD3", value, {
                        1'b1, 23'h0, record.direction, record.port, record.message_type});
            records_read++;
          end
        end
        default: ;
      endcase
    endfunction

    function void apb_step(dmp_tc_sample_t sample);
      bit expected_error;
      if (!(sample.psel && sample.penable)) return;
      if (!sample.pready) begin
        error("APB access with a wait state");
        return;
      end
      expected_error = access_error(sample.pwrite, sample.paddr, sample.pstrb);
      if (sample.pslverr != expected_error)
        error($sformatf(
              "pslverr %0d for a %s at 0x%03h with pstrb %h, the model has %0d",
              sample.pslverr,
              sample.pwrite ? "write" : "read",
              sample.paddr,
              sample.pstrb,
              expected_error
              ));
      if (expected_error) return;
      if (sample.pwrite) begin
        write_pending = 1'b1;
        write_address = sample.paddr;
        write_data = sample.pwdata;
      end else check_read(sample.paddr, sample.prdata);
    endfunction

    // irq follows INT_STATUS and INT_MASK of the cycle before
    function void irq_step(dmp_tc_sample_t sample);
      bit any_set = 1'b0;
      bit open = 1'b0;
      if (irq_known) begin
        irq_checks++;
        if (sample.irq != irq_expected)
          error($sformatf(
                "irq is %0d, the model has %0d (INT_MASK %h, capture level %0d with %0d entered and %0d offered, last entry in cycle %0d, last pop in cycle %0d, threshold %0d)",
                sample.irq,
                irq_expected,
                irq_mask,
                irq_level,
                irq_entered,
                irq_offered,
                irq_last_entry,
                last_pop,
                irq_threshold
                ));
      end
      for (int i = 0; i < INT_W; i++) begin
        int known;
        if (!regs.int_mask[i]) continue;
        known = status_bit(i);
        if (known == 1) any_set = 1'b1;
        if (known < 0) open = 1'b1;
      end
      irq_known = any_set || !open;
      irq_expected = any_set;
      irq_mask = regs.int_mask;
      irq_level = capture_level();
      irq_entered = entered_level();
      irq_offered = 0;
      foreach (slots[i]) irq_offered += slots[i].valid;
      irq_last_entry = queue.size() != 0 ? queue[queue.size()-1].entered : -1;
      irq_threshold  = int'(regs.capture_threshold);
    endfunction

    // Nothing left in flight in the engine
    function bit idle();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (in_frames[p].size() != 0 || out_current[p] != null || out_done[p].size() != 0)
          return 1'b0;
        if (stamps_due[p].size() != 0 || taps[p].in_frame) return 1'b0;
      end
      if (offers.size() != 0) return 1'b0;
      foreach (slots[i]) if (slots[i].valid) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Beats of a frame on a 16-bit stream
  function automatic int beat_count(int octets);
    return (octets + 1) / 2;
  endfunction

  function automatic string result_name(dmp_tc_result_e result);
    return result.name();
  endfunction

endpackage
