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

    // Take the common header when it is all there
    if (walk.ethertype != ETHERTYPE_PTP) return walk;
    if (n < walk.header_offset + HEADER_OCTETS) return walk;
    if (octets[walk.header_offset+1][3:0] != PTP_VERSION) return walk;
    walk.ptp = 1'b1;
    walk.message_type = octets[walk.header_offset][3:0];
    walk.msg_class = walk.message_type <= MSG_PDELAY_RESP ? CLASS_EVENT : CLASS_GENERAL;
    walk.domain = octets[walk.header_offset+HEADER_DOMAIN];
    walk.sequence_id = {
      octets[walk.header_offset+HEADER_SEQUENCE_ID], octets[walk.header_offset+HEADER_SEQUENCE_ID+1]
    };
    for (int i = 0; i < 8; i++)
    walk.correction = {walk.correction[55:0], octets[walk.correction_offset+i]};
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
    result.apply = settings.enable && result.walk.ptp && result.walk.msg_class == CLASS_EVENT &&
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
      while (result.size() < min_length - (fcs ? FCS_OCTETS : 0)) result.push_back(8'h00);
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

  // Beats of a frame on a 16-bit stream
  function automatic int beat_count(int octets);
    return (octets + 1) / 2;
  endfunction

  function automatic string result_name(dmp_tc_result_e result);
    return result.name();
  endfunction

endpackage
