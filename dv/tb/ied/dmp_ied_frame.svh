// GOOSE frame encoder

typedef byte unsigned ied_octets_t[$];

// BER length forms
typedef enum int {
  FORM_SHORT,
  FORM_81,
  FORM_82,
  FORM_INDEFINITE,
  FORM_83,
  FORM_84,
  FORM_RAW
} length_form_e;

// Faults an IED can put into a frame, one per rejection kind
typedef enum int {
  CORRUPT_NONE,
  CORRUPT_TRUNCATE,
  CORRUPT_PDU_LENGTH,
  CORRUPT_CHILD_OVERRUN,
  CORRUPT_HEADER_LENGTH_SHORT,
  CORRUPT_HEADER_LENGTH_EIGHT,
  CORRUPT_HEADER_LENGTH_LONG,
  CORRUPT_INDEFINITE,
  CORRUPT_LONG_FORM,
  CORRUPT_PDU_TAG,
  CORRUPT_UNKNOWN_TAG,
  CORRUPT_ORDER,
  CORRUPT_REPEAT,
  CORRUPT_MISSING,
  CORRUPT_INTEGER_EMPTY,
  CORRUPT_INTEGER_LONG,
  CORRUPT_INTEGER_NO_ZERO,
  CORRUPT_BOOLEAN_SIZE,
  CORRUPT_MAC_ERROR,
  CORRUPT_BIT_FLIP,
  CORRUPT_COUNT
} corruption_e;

// goosePdu child tags
localparam byte unsigned TAG_GOCB_REF = 8'h80;
localparam byte unsigned TAG_TAL = 8'h81;
localparam byte unsigned TAG_DAT_SET = 8'h82;
localparam byte unsigned TAG_GO_ID = 8'h83;
localparam byte unsigned TAG_T = 8'h84;
localparam byte unsigned TAG_ST_NUM = 8'h85;
localparam byte unsigned TAG_SQ_NUM = 8'h86;
localparam byte unsigned TAG_SIMULATION = 8'h87;
localparam byte unsigned TAG_CONF_REV = 8'h88;
localparam byte unsigned TAG_NDS_COM = 8'h89;
localparam byte unsigned TAG_NUM_ENTRIES = 8'h8A;
localparam byte unsigned TAG_ALL_DATA = 8'hAB;
localparam byte unsigned TAG_GOOSE_PDU = 8'h61;

class dmp_ied_tlv;
  byte unsigned tag;
  ied_octets_t content;
  length_form_e form;
  int length_delta;
  byte unsigned raw_length;

  // Position in the serialized frame
  int tag_offset;
  int value_offset;
  int end_offset;

  function new(byte unsigned tag, ied_octets_t content);
    this.tag = tag;
    this.content = content;
    form = FORM_SHORT;
  endfunction
endclass

class dmp_ied_frame;
  // Ethernet
  bit [47:0] destination;
  bit [47:0] source;
  bit vlan_tagged;
  bit [2:0] vlan_priority;
  bit [11:0] vid;
  bit [15:0] ether_type;

  // GOOSE header
  bit [15:0] appid;
  bit [15:0] reserved1;
  bit [15:0] reserved2;
  int header_length_delta;
  int header_length_value;

  // goosePdu fields
  string gocb_ref;
  bit [31:0] tal;
  string dat_set;
  bit has_go_id;
  string go_id;
  longint unsigned time_ns;
  bit [31:0] st_num;
  bit [31:0] sq_num;
  bit has_simulation;
  bit simulation;
  bit [31:0] conf_rev;
  bit has_ndscom;
  bit ndscom;
  int num_entries;
  int entry_seed;

  // Encoding choices: integer widths by tag (0 for minimal BER) and length forms
  int integer_width[byte unsigned];
  length_form_e pdu_form;
  byte unsigned pdu_raw_length;
  int pdu_length_delta;
  byte unsigned pdu_tag;

  // Wire
  int pad_to;
  int fcs_octets;
  int truncate_to;
  bit mac_error;
  corruption_e corruption;
  string note;

  // Serialized form
  dmp_ied_tlv children[$];
  ied_octets_t octets;
  int header_offset;
  int pdu_offset;

  function new();
    destination = 48'h010C_CD01_0000;
    source = 48'h0250_C200_0001;
    ether_type = 16'h88B8;
    appid = 16'h0001;
    header_length_value = -1;
    gocb_ref = "IED1LD0/LLN0$GO$gcb01";
    dat_set = "IED1LD0/LLN0$ds01";
    go_id = "IED1_GOOSE1";
    tal = 32'd2000;
    st_num = 32'd1;
    conf_rev = 32'd1;
    num_entries = 3;
    pdu_form = FORM_SHORT;
    pdu_tag = TAG_GOOSE_PDU;
    pad_to = 60;
    truncate_to = -1;
    corruption = CORRUPT_NONE;
  endfunction

  function dmp_ied_frame copy();
    dmp_ied_frame other = new();
    other.destination = destination;
    other.source = source;
    other.vlan_tagged = vlan_tagged;
    other.vlan_priority = vlan_priority;
    other.vid = vid;
    other.ether_type = ether_type;
    other.appid = appid;
    other.reserved1 = reserved1;
    other.reserved2 = reserved2;
    other.header_length_delta = header_length_delta;
    other.header_length_value = header_length_value;
    other.gocb_ref = gocb_ref;
    other.tal = tal;
    other.dat_set = dat_set;
    other.has_go_id = has_go_id;
    other.go_id = go_id;
    other.time_ns = time_ns;
    other.st_num = st_num;
    other.sq_num = sq_num;
    other.has_simulation = has_simulation;
    other.simulation = simulation;
    other.conf_rev = conf_rev;
    other.has_ndscom = has_ndscom;
    other.ndscom = ndscom;
    other.num_entries = num_entries;
    other.entry_seed = entry_seed;
    other.integer_width = integer_width;
    other.pdu_form = pdu_form;
    other.pdu_raw_length = pdu_raw_length;
    other.pdu_length_delta = pdu_length_delta;
    other.pdu_tag = pdu_tag;
    other.pad_to = pad_to;
    other.fcs_octets = fcs_octets;
    other.truncate_to = truncate_to;
    other.mac_error = mac_error;
    other.corruption = corruption;
    other.note = note;
    return other;
  endfunction

  // Octets of a BER unsigned integer, minimal with a sign octet, or exactly width octets
  static function ied_octets_t encode_unsigned(bit [31:0] value, int width = 0);
    ied_octets_t result;
    bit [39:0] wide = {8'h00, value};
    int count = width;
    if (count == 0) begin
      count = 1;
      while (count < 5 && (wide >> (8 * count - 1)) != 0) count++;
    end
    for (int i = count - 1; i >= 0; i--) result.push_back(i < 5 ? wide[8*i+:8] : 8'h00);
    return result;
  endfunction

  static function ied_octets_t encode_length(int length, length_form_e form,
                                             byte unsigned raw = 8'h80);
    ied_octets_t result;
    case (form)
      FORM_81: result = '{8'h81, 8'(length)};
      FORM_82: result = '{8'h82, 8'(length >> 8), 8'(length)};
      FORM_INDEFINITE: result = '{8'h80};
      FORM_83: result = '{8'h83, 8'(length >> 16), 8'(length >> 8), 8'(length)};
      FORM_RAW: result = '{raw};
      FORM_84: result = '{8'h84, 8'(length >> 24), 8'(length >> 16), 8'(length >> 8), 8'(length)};
      default: begin
        if (length < 128) result = '{8'(length)};
        else if (length < 256) result = '{8'h81, 8'(length)};
        else result = '{8'h82, 8'(length >> 8), 8'(length)};
      end
    endcase
    return result;
  endfunction

  static function ied_octets_t text_octets(string text);
    ied_octets_t result;
    for (int i = 0; i < text.len(); i++) result.push_back(text[i]);
    return result;
  endfunction

  // UtcTime: seconds, 24-bit fraction and a quality octet
  static function ied_octets_t utc_time(longint unsigned time_ns);
    ied_octets_t result;
    longint unsigned seconds = time_ns / 64'd1_000_000_000;
    longint unsigned fraction = ((time_ns % 64'd1_000_000_000) << 24) / 64'd1_000_000_000;
    for (int i = 3; i >= 0; i--) result.push_back(seconds[8*i+:8]);
    for (int i = 2; i >= 0; i--) result.push_back(fraction[8*i+:8]);
    result.push_back(8'h0A);
    return result;
  endfunction

  // Data entries: booleans, double-point bit strings and integers in turn
  function ied_octets_t all_data_content();
    ied_octets_t result;
    int value = entry_seed;
    for (int i = 0; i < num_entries; i++) begin
      value = value * 1103515245 + 12345;
      case (i % 3)
        0: result = {result, 8'h83, 8'h01, 8'(value[16])};
        1: result = {result, 8'h84, 8'h02, 8'h06, value[17] ? 8'h40 : 8'h80};
        default: result = {result, 8'h85, 8'h01, 8'(value[22:16] & 8'h7F)};
      endcase
    end
    return result;
  endfunction

  function ied_octets_t integer_content(byte unsigned tag, bit [31:0] value);
    return encode_unsigned(value, integer_width.exists(tag) ? integer_width[tag] : 0);
  endfunction

  // Children from the fields, in table order
  function void build_children();
    dmp_ied_tlv item;
    children.delete();
    children.push_back(child(TAG_GOCB_REF, text_octets(gocb_ref)));
    children.push_back(child(TAG_TAL, integer_content(TAG_TAL, tal)));
    children.push_back(child(TAG_DAT_SET, text_octets(dat_set)));
    if (has_go_id) children.push_back(child(TAG_GO_ID, text_octets(go_id)));
    children.push_back(child(TAG_T, utc_time(time_ns)));
    children.push_back(child(TAG_ST_NUM, integer_content(TAG_ST_NUM, st_num)));
    children.push_back(child(TAG_SQ_NUM, integer_content(TAG_SQ_NUM, sq_num)));
    if (has_simulation) begin
      item = new(TAG_SIMULATION, '{simulation ? 8'hFF : 8'h00});
      children.push_back(item);
    end
    children.push_back(child(TAG_CONF_REV, integer_content(TAG_CONF_REV, conf_rev)));
    if (has_ndscom) begin
      item = new(TAG_NDS_COM, '{ndscom ? 8'hFF : 8'h00});
      children.push_back(item);
    end
    children.push_back(child(TAG_NUM_ENTRIES, integer_content(TAG_NUM_ENTRIES, num_entries)));
    children.push_back(child(TAG_ALL_DATA, all_data_content()));
  endfunction

  static function dmp_ied_tlv child(byte unsigned tag, ied_octets_t content);
    dmp_ied_tlv item = new(tag, content);
    return item;
  endfunction

  function int find_child(byte unsigned tag);
    foreach (children[i]) if (children[i].tag == tag) return i;
    return -1;
  endfunction

  // Serialize the children and the headers, keeping every TLV position
  function void encode();
    ied_octets_t pdu;
    ied_octets_t length_octets;
    int header_length;
    int position;
    if (children.size() == 0) build_children();
    octets.delete();

    // Ethernet header and tag
    for (int i = 5; i >= 0; i--) octets.push_back(destination[8*i+:8]);
    for (int i = 5; i >= 0; i--) octets.push_back(source[8*i+:8]);
    if (vlan_tagged)
      octets = {octets, 8'h81, 8'h00, 8'({vlan_priority, 1'b0, vid[11:8]}), vid[7:0]};
    octets = {octets, ether_type[15:8], ether_type[7:0]};
    header_offset = octets.size();
    if (ether_type != 16'h88B8) begin
      for (int i = 0; i < 46; i++) octets.push_back(8'(i * 7 + 3));
      finish_wire();
      return;
    end

    // goosePdu content, placed after the header and the goosePdu tag and length
    foreach (children[i]) begin
      length_octets = encode_length(
          children[i].content.size() + children[i].length_delta,
          children[i].form,
          children[i].raw_length
      );
      children[i].tag_offset = pdu.size();
      pdu.push_back(children[i].tag);
      pdu = {pdu, length_octets};
      children[i].value_offset = pdu.size();
      pdu = {pdu, children[i].content};
      children[i].end_offset = pdu.size();
    end
    length_octets = encode_length(pdu.size() + pdu_length_delta, pdu_form, pdu_raw_length);
    pdu_offset = header_offset + 8;
    position = pdu_offset + 1 + length_octets.size();
    foreach (children[i]) begin
      children[i].tag_offset += position;
      children[i].value_offset += position;
      children[i].end_offset += position;
    end
    pdu = {pdu_tag, length_octets, pdu};

    // GOOSE header
    header_length = 8 + pdu.size() + header_length_delta;
    if (header_length_value >= 0) header_length = header_length_value;
    octets = {
      octets,
      appid[15:8],
      appid[7:0],
      8'(header_length >> 8),
      8'(header_length),
      reserved1[15:8],
      reserved1[7:0],
      reserved2[15:8],
      reserved2[7:0]
    };
    octets = {octets, pdu};
    finish_wire();
  endfunction

  // Padding, FCS and truncation
  function void finish_wire();
    while (octets.size() < pad_to) octets.push_back(8'h00);
    for (int i = 0; i < fcs_octets; i++) octets.push_back(8'(8'hA5 ^ i));
    if (truncate_to >= 0) while (octets.size() > truncate_to) void'(octets.pop_back());
  endfunction

  // Every integer of the goosePdu is a valid BER encoding of its unsigned value
  function bit ber_clean();
    int index;
    byte unsigned tags[4] = '{TAG_TAL, TAG_ST_NUM, TAG_SQ_NUM, TAG_CONF_REV};
    if (corruption != CORRUPT_NONE || mac_error) return 1'b0;
    foreach (tags[i]) begin
      index = find_child(tags[i]);
      if (index < 0 || children[index].content.size() == 0) return 1'b0;
      if (children[index].content[0][7]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Put one fault into the children or the headers before encoding
  function void corrupt(corruption_e kind);
    int index;
    int count;
    dmp_ied_tlv moved;
    dmp_ied_tlv item;
    byte unsigned integer_tags[4] = '{TAG_TAL, TAG_ST_NUM, TAG_SQ_NUM, TAG_CONF_REV};
    if (children.size() == 0) build_children();
    corruption = kind;
    case (kind)
      CORRUPT_TRUNCATE: begin
        encode();
        pad_to = 0;
        fcs_octets = 0;
        truncate_to = $urandom_range(pdu_offset + 1, octets.size() - 1);
        note = $sformatf("truncated to %0d octets", truncate_to);
      end
      CORRUPT_PDU_LENGTH: begin
        pdu_length_delta = $urandom_range(0, 1) == 1 ? 1 : -1;
        note = $sformatf("goosePdu length %0d", pdu_length_delta);
      end
      CORRUPT_CHILD_OVERRUN: begin
        children[children.size()-1].length_delta = $urandom_range(1, 3);
        note = "allData runs past the goosePdu";
      end
      CORRUPT_HEADER_LENGTH_SHORT: begin
        header_length_value = $urandom_range(0, 7);
        note = $sformatf("header Length %0d", header_length_value);
      end
      CORRUPT_HEADER_LENGTH_EIGHT: begin
        header_length_value = 8;
        note = "header Length 8";
      end
      CORRUPT_HEADER_LENGTH_LONG: begin
        header_length_delta = $urandom_range(1, 4);
        pad_to = 200;
        note = $sformatf("header Length %0d too long", header_length_delta);
      end
      CORRUPT_INDEFINITE: begin
        index = $urandom_range(0, children.size() - 1);
        children[index].form = FORM_INDEFINITE;
        note = $sformatf("indefinite length on 0x%02h", children[index].tag);
      end
      CORRUPT_LONG_FORM: begin
        index = $urandom_range(0, children.size() - 1);
        children[index].form = $urandom_range(0, 1) == 1 ? FORM_83 : FORM_84;
        note = $sformatf("long length form on 0x%02h", children[index].tag);
      end
      CORRUPT_PDU_TAG: begin
        pdu_tag = $urandom_range(0, 1) == 1 ? 8'h62 : 8'hA1;
        note = $sformatf("goosePdu tag 0x%02h", pdu_tag);
      end
      CORRUPT_UNKNOWN_TAG: begin
        index = $urandom_range(0, children.size());
        item  = new(8'h8C + 8'($urandom_range(0, 3)), '{8'h01});
        children.insert(index, item);
        note = $sformatf("unknown tag 0x%02h", item.tag);
      end
      CORRUPT_ORDER: begin
        index = $urandom_range(0, children.size() - 2);
        moved = children[index];
        children[index] = children[index+1];
        children[index+1] = moved;
        note = $sformatf("0x%02h after 0x%02h", children[index].tag, moved.tag);
      end
      CORRUPT_REPEAT: begin
        index = $urandom_range(0, children.size() - 1);
        item  = new(children[index].tag, children[index].content);
        children.insert(index + 1, item);
        note = $sformatf("0x%02h repeated", item.tag);
      end
      CORRUPT_MISSING: begin
        do
        index = $urandom_range(0, children.size() - 1);
        while (children[index].tag inside {TAG_GO_ID, TAG_SIMULATION, TAG_NDS_COM});
        note = $sformatf("0x%02h left out", children[index].tag);
        children.delete(index);
      end
      CORRUPT_INTEGER_EMPTY: begin
        index = find_child(integer_tags[$urandom_range(0, 3)]);
        children[index].content.delete();
        note = $sformatf("empty integer 0x%02h", children[index].tag);
      end
      CORRUPT_INTEGER_LONG: begin
        index = find_child(integer_tags[$urandom_range(0, 3)]);
        count = $urandom_range(6, 9);
        children[index].content.delete();
        for (int i = 0; i < count; i++) children[index].content.push_back(8'(i == count - 1));
        note = $sformatf("%0d-octet integer 0x%02h", count, children[index].tag);
      end
      CORRUPT_INTEGER_NO_ZERO: begin
        index = find_child(integer_tags[$urandom_range(0, 3)]);
        children[index].content = '{8'h01, 8'h00, 8'h00, 8'h00, 8'h02};
        note = $sformatf("five octets without a zero on 0x%02h", children[index].tag);
      end
      CORRUPT_BOOLEAN_SIZE: begin
        index = find_child(TAG_SIMULATION);
        if (index < 0) index = find_child(TAG_NDS_COM);
        if (index < 0) begin
          index = find_child(TAG_SQ_NUM) + 1;
          item  = new(TAG_SIMULATION, '{});
          children.insert(index, item);
        end
        count = $urandom_range(0, 1) == 1 ? 0 : $urandom_range(2, 3);
        children[index].content.delete();
        for (int i = 0; i < count; i++) children[index].content.push_back(8'h00);
        note = $sformatf("%0d-octet boolean 0x%02h", count, children[index].tag);
      end
      CORRUPT_MAC_ERROR: begin
        mac_error = 1'b1;
        note = "MAC error";
      end
      CORRUPT_BIT_FLIP: begin
        encode();
        index = $urandom_range(header_offset, octets.size() - 1);
        octets[index] ^= 8'(1 << $urandom_range(0, 7));
        note = $sformatf("bit flipped in octet %0d", index);
      end
      default: ;
    endcase
  endfunction

  // Serialized octets, encoding first unless a bit flip already changed them
  function ied_octets_t serialize();
    if (corruption != CORRUPT_BIT_FLIP || octets.size() == 0) encode();
    return octets;
  endfunction
endclass
