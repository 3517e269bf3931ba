// HSR and PRP frame builder

typedef byte unsigned dmp_hsr_octets_t[$];

typedef enum int {
  ENCAP_NONE,
  ENCAP_HSR,
  ENCAP_PRP
} dmp_hsr_encap_e;

class dmp_hsr_frame;
  bit [47:0] destination;
  bit [47:0] source;
  bit vlan_tagged;
  bit [11:0] vid;
  bit [2:0] pcp;
  dmp_hsr_encap_e encap;

  // Redundancy fields, with an offset that makes the LSDU size wrong on purpose
  bit [15:0] seq;
  bit [3:0] path;
  bit [3:0] lan_id;
  int lsdu_error;
  bit [15:0] suffix;

  // Payload after the EtherType, padded to min_length octets without the FCS
  bit [15:0] ethertype;
  byte unsigned payload[$];
  int min_length;

  // Tap faults: FCS octets, a cut after truncate_to octets, the MAC error bit
  int fcs_octets;
  int truncate_to;
  bit mac_error;

  function new();
    destination = 48'h010C_CD01_0000;
    source = 48'h0250_C200_0000;
    vid = 12'd1;
    encap = ENCAP_HSR;
    lan_id = LAN_ID_A;
    suffix = PRP_SUFFIX;
    ethertype = 16'h88B5;
    min_length = 60;
    truncate_to = -1;
  endfunction

  function dmp_hsr_frame clone();
    dmp_hsr_frame copy = new();
    copy.destination = destination;
    copy.source = source;
    copy.vlan_tagged = vlan_tagged;
    copy.vid = vid;
    copy.pcp = pcp;
    copy.encap = encap;
    copy.seq = seq;
    copy.path = path;
    copy.lan_id = lan_id;
    copy.lsdu_error = lsdu_error;
    copy.suffix = suffix;
    copy.ethertype = ethertype;
    copy.payload = payload;
    copy.min_length = min_length;
    copy.fcs_octets = fcs_octets;
    copy.truncate_to = truncate_to;
    copy.mac_error = mac_error;
    return copy;
  endfunction

  function int vlan_octets();
    return vlan_tagged ? 4 : 0;
  endfunction

  // Fill the payload with a counting pattern
  function void fill(int octets, byte unsigned first = 8'h00);
    payload.delete();
    for (int i = 0; i < octets; i++) payload.push_back(8'(first + byte'(i)));
  endfunction

  // Frame octets without the FCS and before any cut
  function dmp_hsr_octets_t body();
    dmp_hsr_octets_t octets;
    int length;
    int lsdu;
    for (int i = 5; i >= 0; i--) octets.push_back(destination[8*i+:8]);
    for (int i = 5; i >= 0; i--) octets.push_back(source[8*i+:8]);
    if (vlan_tagged) begin
      octets.push_back(8'h81);
      octets.push_back(8'h00);
      octets.push_back({pcp, 1'b0, vid[11:8]});
      octets.push_back(vid[7:0]);
    end
    if (encap == ENCAP_HSR) begin
      octets.push_back(ETHERTYPE_HSR[15:8]);
      octets.push_back(ETHERTYPE_HSR[7:0]);
      repeat (4) octets.push_back(8'h00);
    end
    octets.push_back(ethertype[15:8]);
    octets.push_back(ethertype[7:0]);
    foreach (payload[i]) octets.push_back(payload[i]);

    // Pad, leaving room for a trailer
    length = octets.size() + ((encap == ENCAP_PRP) ? PRP_TRAILER_OCTETS : 0);
    while (length < min_length) begin
      octets.push_back(8'h00);
      length++;
    end
    lsdu = length - 14 - vlan_octets() + lsdu_error;

    // Fill in the tag or append the trailer
    if (encap == ENCAP_HSR) begin
      octets[14+vlan_octets()] = {path, 4'(lsdu >> 8)};
      octets[15+vlan_octets()] = 8'(lsdu);
      octets[16+vlan_octets()] = seq[15:8];
      octets[17+vlan_octets()] = seq[7:0];
    end else if (encap == ENCAP_PRP) begin
      octets.push_back(seq[15:8]);
      octets.push_back(seq[7:0]);
      octets.push_back({lan_id, 4'(lsdu >> 8)});
      octets.push_back(8'(lsdu));
      octets.push_back(suffix[15:8]);
      octets.push_back(suffix[7:0]);
    end
    return octets;
  endfunction

  // Ethernet CRC-32, reflected, sent low octet first
  static function bit [31:0] crc32(dmp_hsr_octets_t octets);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (octets[i]) begin
      crc ^= 32'(octets[i]);
      repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Octets as they cross the tap
  function dmp_hsr_octets_t octets();
    dmp_hsr_octets_t result = body();
    bit [31:0] fcs;
    if (fcs_octets == 4) begin
      fcs = crc32(result);
      for (int i = 0; i < 4; i++) result.push_back(fcs[8*i+:8]);
    end
    if (truncate_to >= 0) while (result.size() > truncate_to) void'(result.pop_back());
    return result;
  endfunction

  // Correct LSDU size of the frame as built
  function int lsdu_size();
    return body().size() - 14 - vlan_octets();
  endfunction

  function string describe();
    string text;
    case (encap)
      ENCAP_HSR: text = $sformatf("HSR seq %04h path %0h", seq, path);
      ENCAP_PRP: text = $sformatf("PRP seq %04h lan %0h", seq, lan_id);
      default:   text = "untagged";
    endcase
    text = {text, $sformatf(" sa %012h %0d octets", source, octets().size())};
    if (mac_error) text = {text, " MAC error"};
    if (lsdu_error != 0) text = {text, " bad size"};
    if (truncate_to >= 0) text = {text, " truncated"};
    return text;
  endfunction
endclass

// GOOSE payload, with a Length that lets tshark find a trailer behind it
class dmp_hsr_goose;
  static function void put(ref byte unsigned list[$], input byte unsigned tag,
                           input byte unsigned value[$]);
    list.push_back(tag);
    list.push_back(8'(value.size()));
    foreach (value[i]) list.push_back(value[i]);
  endfunction

  static function void put_number(ref byte unsigned list[$], input byte unsigned tag,
                                  input bit [31:0] number);
    byte unsigned value[$];
    for (int i = 3; i >= 0; i--) value.push_back(number[8*i+:8]);
    while (value.size() > 1 && value[0] == 8'h00 && value[1] < 8'h80) void'(value.pop_front());
    if (value[0] >= 8'h80) value.push_front(8'h00);
    put(list, tag, value);
  endfunction

  static function void put_text(ref byte unsigned list[$], input byte unsigned tag,
                                input string text);
    byte unsigned value[$];
    for (int i = 0; i < text.len(); i++) value.push_back(text[i]);
    put(list, tag, value);
  endfunction

  static function void fill(dmp_hsr_frame frame, bit [15:0] appid, bit [31:0] st_num,
                            bit [31:0] sq_num, bit [31:0] tal_ms, string reference);
    byte unsigned fields[$];
    byte unsigned stamp[$];
    byte unsigned all_data[$];
    byte unsigned pdu[$];
    int length;

    // Mandatory goosePdu fields
    put_text(fields, 8'h80, reference);
    put_number(fields, 8'h81, tal_ms);
    put_text(fields, 8'h82, "LD/LLN0$ds");
    repeat (8) stamp.push_back(8'h00);
    put(fields, 8'h84, stamp);
    put_number(fields, 8'h85, st_num);
    put_number(fields, 8'h86, sq_num);
    put_number(fields, 8'h87, 0);
    put_number(fields, 8'h88, 1);
    put_number(fields, 8'h89, 0);
    put_number(fields, 8'h8A, 1);
    put_number(all_data, 8'h83, 1);
    put(fields, 8'hAB, all_data);
    put(pdu, 8'h61, fields);

    // APPID, Length and the two reserved words
    length = 8 + pdu.size();
    frame.ethertype = 16'h88B8;
    frame.payload = {
      appid[15:8], appid[7:0], 8'(length >> 8), 8'(length), 8'h00, 8'h00, 8'h00, 8'h00
    };
    foreach (pdu[i]) frame.payload.push_back(pdu[i]);
  endfunction
endclass
