// Octet-level reference parser

package parser_ref_pkg;

  typedef byte unsigned octet_q_t[$];

  // Reason codes of the specification
  localparam int REASON_OK = 0;
  localparam int REASON_NON_GOOSE = 10;
  localparam int REASON_MAC_ERROR = 11;
  localparam int REASON_BAD_LENGTH = 12;
  localparam int REASON_UNSUPPORTED_LENGTH = 13;
  localparam int REASON_BAD_VALUE = 14;
  localparam int REASON_MISSING_FIELD = 15;
  localparam int REASON_UNKNOWN_FIELD = 16;
  localparam int REASON_TRUNCATED = 17;

  localparam int MAX_FRAME_OCTETS = 65535;
  localparam int FIELD_COUNT = 12;
  localparam int FIELD_ALL_DATA = 11;

  typedef struct packed {
    logic [63:0] timestamp;
    logic        goose_ok;
    logic [4:0]  reason;
    logic [47:0] dst_mac;
    logic [11:0] vid;
    logic [15:0] appid;
    logic [8:0]  hash0;
    logic [8:0]  hash1;
    logic [31:0] st_num;
    logic [31:0] sq_num;
    logic [31:0] conf_rev;
    logic        simulation;
    logic        nds_com;
    logic [51:0] tal_ns;
  } parser_expect_t;

  function automatic string reason_name(int reason);
    case (reason)
      REASON_OK: return "OK";
      REASON_NON_GOOSE: return "NON_GOOSE";
      REASON_MAC_ERROR: return "MAC_ERROR";
      REASON_BAD_LENGTH: return "BAD_LENGTH";
      REASON_UNSUPPORTED_LENGTH: return "UNSUPPORTED_LENGTH";
      REASON_BAD_VALUE: return "BAD_VALUE";
      REASON_MISSING_FIELD: return "MISSING_FIELD";
      REASON_UNKNOWN_FIELD: return "UNKNOWN_FIELD";
      REASON_TRUNCATED: return "TRUNCATED";
      default: return $sformatf("REASON_%0d", reason);
    endcase
  endfunction

  // Bit-serial CRC of the match key, MSB first
  function automatic logic [8:0] key_crc(logic [75:0] key, logic [8:0] poly);
    logic [8:0] remainder = '0;
    for (int k = 75; k >= 0; k--) begin
      logic feedback = remainder[8] ^ key[k];
      remainder = {remainder[7:0], 1'b0};
      if (feedback) remainder = remainder ^ poly;
    end
    return remainder;
  endfunction

  class parser_ref;
    octet_q_t        octets;
    int              count;
    int              pos;
    int              length_value;

    logic     [47:0] dst_mac;
    logic     [11:0] vid;
    logic     [15:0] appid;
    logic     [31:0] tal;
    logic     [31:0] st_num;
    logic     [31:0] sq_num;
    logic     [31:0] conf_rev;
    logic            simulation;
    logic            nds_com;

    static function bit mandatory(int index);
      return !(index == 3 || index == 7 || index == 9);
    endfunction

    static function bit integer_field(int index);
      return index == 1 || index == 5 || index == 6 || index == 8;
    endfunction

    static function bit boolean_field(int index);
      return index == 7 || index == 9;
    endfunction

    static function int field_index(byte unsigned tag);
      if (tag >= 8'h80 && tag <= 8'h8A) return int'(tag) - 'h80;
      if (tag == 8'hAB) return FIELD_ALL_DATA;
      return -1;
    endfunction

    // Read one BER length at pos, every octet of it inside its parent
    function int read_length(int parent_end);
      byte unsigned first;
      int extra;
      if (pos >= count) return REASON_TRUNCATED;
      if (pos >= parent_end) return REASON_BAD_LENGTH;
      first = octets[pos++];
      if (first < 8'h80) begin
        length_value = first;
        return REASON_OK;
      end
      if (first != 8'h81 && first != 8'h82) return REASON_UNSUPPORTED_LENGTH;
      extra = first == 8'h81 ? 1 : 2;
      length_value = 0;
      for (int k = 0; k < extra; k++) begin
        if (pos >= count) return REASON_TRUNCATED;
        if (pos >= parent_end) return REASON_BAD_LENGTH;
        length_value = (length_value << 8) | int'(octets[pos++]);
      end
      return REASON_OK;
    endfunction

    // Walk the frame and return the first error in wire order
    function int walk();
      int ethertype;
      int header;
      int length;
      int apdu_end;
      int pdu_end;
      int child_end;
      int last;
      int index;
      int result;
      logic [31:0] value;

      if (count < 14) return REASON_TRUNCATED;
      for (int k = 0; k < 6; k++) dst_mac = {dst_mac[39:0], octets[k]};
      ethertype = {octets[12], octets[13]};
      header = 14;
      vid = 0;
      if (ethertype == 'h8100) begin
        if (count < 18) return REASON_TRUNCATED;
        vid = {octets[14][3:0], octets[15]};
        ethertype = {octets[16], octets[17]};
        header = 18;
      end
      if (ethertype != 'h88B8) return REASON_NON_GOOSE;

      if (count < header + 4) return REASON_TRUNCATED;
      appid  = {octets[header], octets[header+1]};
      length = {octets[header+2], octets[header+3]};
      if (length < 8) return REASON_BAD_LENGTH;
      if (length == 8) return REASON_MISSING_FIELD;
      if (count < header + 8) return REASON_TRUNCATED;
      apdu_end = header + length;

      pos = header + 8;
      if (pos >= count) return REASON_TRUNCATED;
      if (octets[pos] != 8'h61) return REASON_UNKNOWN_FIELD;
      pos++;
      result = read_length(apdu_end);
      if (result != REASON_OK) return result;
      pdu_end = pos + length_value;
      if (pdu_end != apdu_end) return REASON_BAD_LENGTH;

      last = -1;
      forever begin
        if (pos == pdu_end) begin
          if (last != FIELD_ALL_DATA) return REASON_MISSING_FIELD;
          return REASON_OK;
        end
        if (pos >= count) return REASON_TRUNCATED;
        index = field_index(octets[pos]);
        if (index < 0 || index <= last) return REASON_UNKNOWN_FIELD;
        for (int skipped = last + 1; skipped < index; skipped++) begin
          if (mandatory(skipped)) return REASON_MISSING_FIELD;
        end
        pos++;
        result = read_length(pdu_end);
        if (result != REASON_OK) return result;
        child_end = pos + length_value;
        if (child_end > pdu_end) return REASON_BAD_LENGTH;
        if (integer_field(index) && (length_value == 0 || length_value > 5))
          return REASON_BAD_VALUE;
        if (boolean_field(index) && length_value != 1) return REASON_BAD_VALUE;
        if (integer_field(index) && length_value == 5) begin
          if (pos >= count) return REASON_TRUNCATED;
          if (octets[pos] != 0) return REASON_BAD_VALUE;
        end
        if (child_end > count) return REASON_TRUNCATED;

        value = 0;
        for (int k = pos; k < child_end; k++) value = {value[23:0], octets[k]};
        case (index)
          1: tal = value;
          5: st_num = value;
          6: sq_num = value;
          7: simulation = value != 0;
          8: conf_rev = value;
          9: nds_com = value != 0;
          default: ;
        endcase
        last = index;
        pos  = child_end;
      end
    endfunction

    // Expected descriptor of one frame
    function parser_expect_t parse(octet_q_t frame_octets, bit mac_error, logic [63:0] timestamp);
      parser_expect_t expect_desc;
      int reason;
      octets = frame_octets;
      count = octets.size();
      simulation = 0;
      nds_com = 0;
      reason = walk();
      if (mac_error || count > MAX_FRAME_OCTETS) reason = REASON_MAC_ERROR;

      expect_desc = '0;
      expect_desc.timestamp = timestamp;
      expect_desc.reason = 5'(reason);
      if (reason == REASON_OK) begin
        logic [75:0] key = {dst_mac, vid, appid};
        logic [63:0] tal_ns = 64'(tal) * 64'd1000000;
        expect_desc.goose_ok = 1'b1;
        expect_desc.dst_mac = dst_mac;
        expect_desc.vid = vid;
        expect_desc.appid = appid;
        expect_desc.hash0 = key_crc(key, 9'h011);
        expect_desc.hash1 = key_crc(key, 9'h02D);
        expect_desc.st_num = st_num;
        expect_desc.sq_num = sq_num;
        expect_desc.conf_rev = conf_rev;
        expect_desc.simulation = simulation;
        expect_desc.nds_com = nds_com;
        expect_desc.tal_ns = tal_ns[51:0];
      end
      return expect_desc;
    endfunction

  endclass

endpackage
