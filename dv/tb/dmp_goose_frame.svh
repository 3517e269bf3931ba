// GOOSE frame builder

typedef byte unsigned octets_t[$];

// Length forms
localparam int LENGTH_MINIMAL = 0;
localparam int LENGTH_FORM_81 = 1;
localparam int LENGTH_FORM_82 = 2;
localparam int LENGTH_INDEFINITE = 3;
localparam int LENGTH_FORM_83 = 4;

// Faults a builder can put into a frame
typedef enum int {
  FAULT_TRUNCATE,
  FAULT_PDU_LENGTH,
  FAULT_HEADER_LENGTH,
  FAULT_HEADER_LENGTH_SHORT,
  FAULT_INDEFINITE,
  FAULT_LONG_FORM,
  FAULT_UNKNOWN_TAG,
  FAULT_PDU_TAG,
  FAULT_MISSING,
  FAULT_ORDER,
  FAULT_DUPLICATE,
  FAULT_INT_SIZE,
  FAULT_INT_NO_ZERO,
  FAULT_BOOL_SIZE,
  FAULT_CHILD_OVERRUN,
  FAULT_COUNT
} fault_e;

class dmp_tlv;
  byte unsigned tag;
  byte unsigned content[$];
  int length_form;
  int length_delta;

  function new(byte unsigned tag, octets_t content);
    this.tag = tag;
    this.content = content;
  endfunction
endclass

class dmp_goose_frame;
  // Ethernet
  bit [47:0] da;
  bit [47:0] sa;
  bit vlan_tagged;
  bit [2:0] pcp;
  bit [11:0] vid;
  bit [15:0] ether_type;

  // GOOSE header
  bit [15:0] appid;
  int length_delta;
  bit [15:0] reserved1;
  bit [15:0] reserved2;

  // goosePdu
  string gocb_ref;
  bit [31:0] tal;
  string dat_set;
  bit has_go_id;
  string go_id;
  bit [63:0] t_value;
  bit [31:0] st_num;
  bit [31:0] sq_num;
  bit has_simulation;
  bit simulation;
  bit [31:0] conf_rev;
  bit has_ndscom;
  bit ndscom;
  bit [31:0] num_entries;
  int all_data_octets;
  int pdu_length_delta;
  int pdu_length_form;
  byte unsigned pdu_tag;
  int header_length_override;

  // Wire
  int pad_to;
  int fcs_octets;
  int truncate_to;
  dmp_tlv children[$];
  string fault_text;

  function new();
    da = 48'h010C_CD01_0000;
    sa = 48'h0250_C200_0001;
    ether_type = 16'h88B8;
    appid = 16'h0001;
    gocb_ref = "IED1LD0/LLN0$GO$gcb01";
    dat_set = "IED1LD0/LLN0$ds01";
    go_id = "IED1_GOOSE1";
    tal = 32'd2000;
    st_num = 32'd1;
    sq_num = 32'd0;
    conf_rev = 32'd1;
    num_entries = 32'd4;
    all_data_octets = 12;
    pad_to = 60;
    truncate_to = -1;
    pdu_tag = 8'h61;
    header_length_override = -1;
    t_value = 64'h6789_ABCD_0000_000A;
  endfunction

  // Minimal unsigned BER integer, or a forced number of octets
  static function octets_t encode_unsigned(bit [31:0] value, int octets = 0);
    octets_t result;
    int count;
    if (octets > 0) count = octets;
    else if (value[31]) count = 5;
    else if (value[30:23] != 0) count = 4;
    else if (value[22:15] != 0) count = 3;
    else if (value[14:7] != 0) count = 2;
    else count = 1;
    for (int i = count - 1; i >= 0; i--) result.push_back((i < 4) ? value[8*i+:8] : 8'h00);
    return result;
  endfunction

  static function octets_t encode_length(int length, int form);
    octets_t result;
    case (form)
      LENGTH_FORM_81: result = '{8'h81, 8'(length)};
      LENGTH_FORM_82: result = '{8'h82, 8'(length >> 8), 8'(length)};
      LENGTH_INDEFINITE: result = '{8'h80};
      LENGTH_FORM_83: result = '{8'h83, 8'(length >> 16), 8'(length >> 8), 8'(length)};
      default: begin
        if (length < 128) result = '{8'(length)};
        else if (length < 256) result = '{8'h81, 8'(length)};
        else result = '{8'h82, 8'(length >> 8), 8'(length)};
      end
    endcase
    return result;
  endfunction

  static function octets_t single(byte unsigned value);
    octets_t result;
    result.push_back(value);
    return result;
  endfunction

  static function octets_t encode_string(string text);
    octets_t result;
    for (int i = 0; i < text.len(); i++) result.push_back(text[i]);
    return result;
  endfunction

  static function dmp_tlv tlv(byte unsigned tag, octets_t content);
    dmp_tlv item = new(tag, content);
    return item;
  endfunction

  // Build the children from the fields
  function void build_children();
    octets_t content;
    children.delete();
    children.push_back(tlv(8'h80, encode_string(gocb_ref)));
    children.push_back(tlv(8'h81, encode_unsigned(tal)));
    children.push_back(tlv(8'h82, encode_string(dat_set)));
    if (has_go_id) children.push_back(tlv(8'h83, encode_string(go_id)));
    content.delete();
    for (int i = 7; i >= 0; i--) content.push_back(t_value[8*i+:8]);
    children.push_back(tlv(8'h84, content));
    children.push_back(tlv(8'h85, encode_unsigned(st_num)));
    children.push_back(tlv(8'h86, encode_unsigned(sq_num)));
    if (has_simulation) children.push_back(tlv(8'h87, single(simulation ? 8'hFF : 8'h00)));
    children.push_back(tlv(8'h88, encode_unsigned(conf_rev)));
    if (has_ndscom) children.push_back(tlv(8'h89, single(ndscom ? 8'h01 : 8'h00)));
    children.push_back(tlv(8'h8A, encode_unsigned(num_entries)));
    content.delete();
    for (int i = 0; i < all_data_octets; i++) content.push_back(8'($urandom));
    children.push_back(tlv(8'hAB, content));
  endfunction

  function int find_child(byte unsigned tag);
    foreach (children[i]) if (children[i].tag == tag) return i;
    return -1;
  endfunction

  // Serialize to serialized octets
  function octets_t octets();
    octets_t pdu_content;
    octets_t pdu;
    octets_t frame;
    octets_t length_octets;
    int header_length;
    if (children.size() == 0) build_children();
    foreach (children[i]) begin
      pdu_content.push_back(children[i].tag);
      length_octets = encode_length(children[i].content.size() + children[i].length_delta,
                                    children[i].length_form);
      foreach (length_octets[k]) pdu_content.push_back(length_octets[k]);
      foreach (children[i].content[k]) pdu_content.push_back(children[i].content[k]);
    end
    pdu.push_back(pdu_tag);
    length_octets = encode_length(pdu_content.size() + pdu_length_delta, pdu_length_form);
    foreach (length_octets[k]) pdu.push_back(length_octets[k]);
    foreach (pdu_content[k]) pdu.push_back(pdu_content[k]);

    for (int i = 5; i >= 0; i--) frame.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.push_back(sa[8*i+:8]);
    if (vlan_tagged) begin
      frame.push_back(8'h81);
      frame.push_back(8'h00);
      frame.push_back({pcp, 1'b0, vid[11:8]});
      frame.push_back(vid[7:0]);
    end
    frame.push_back(ether_type[15:8]);
    frame.push_back(ether_type[7:0]);
    if (ether_type == 16'h88B8) begin
      header_length = 8 + pdu.size() + length_delta;
      if (header_length_override >= 0) header_length = header_length_override;
      frame.push_back(appid[15:8]);
      frame.push_back(appid[7:0]);
      frame.push_back(8'(header_length >> 8));
      frame.push_back(8'(header_length));
      frame.push_back(reserved1[15:8]);
      frame.push_back(reserved1[7:0]);
      frame.push_back(reserved2[15:8]);
      frame.push_back(reserved2[7:0]);
      foreach (pdu[k]) frame.push_back(pdu[k]);
    end else begin
      for (int i = 0; i < 46; i++) frame.push_back(8'($urandom));
    end
    while (frame.size() < pad_to) frame.push_back(8'h00);
    for (int i = 0; i < fcs_octets; i++) frame.push_back(8'($urandom));
    if (truncate_to >= 0) while (frame.size() > truncate_to) void'(frame.pop_back());
    return frame;
  endfunction

  // Offset of the goosePdu tag in the serialized frame
  function int pdu_offset();
    return vlan_tagged ? 26 : 22;
  endfunction

  // Put one fault into the frame
  function void add_fault(fault_e fault);
    int index;
    int other;
    dmp_tlv moved;
    octets_t serialized;
    if (children.size() == 0) build_children();
    case (fault)
      FAULT_TRUNCATE: begin
        pad_to = 0;
        fcs_octets = 0;
        serialized = octets();
        truncate_to = pdu_offset() + 1 + $urandom_range(0, serialized.size() - pdu_offset() - 2);
        fault_text = $sformatf("truncated to %0d octets", truncate_to);
      end
      FAULT_PDU_LENGTH: begin
        pdu_length_delta = ($urandom_range(0, 1) == 0) ? -1 : 1;
        fault_text = "goosePdu length off by one";
      end
      FAULT_HEADER_LENGTH: begin
        length_delta = ($urandom_range(0, 1) == 0) ? -1 : 2;
        pad_to = 100;
        fault_text = "header Length off";
      end
      FAULT_HEADER_LENGTH_SHORT: begin
        header_length_override = $urandom_range(0, 8);
        fault_text = $sformatf("header Length %0d", header_length_override);
      end
      FAULT_INDEFINITE: begin
        index = $urandom_range(0, children.size() - 1);
        children[index].length_form = LENGTH_INDEFINITE;
        fault_text = $sformatf("indefinite length on tag 0x%02h", children[index].tag);
      end
      FAULT_LONG_FORM: begin
        index = $urandom_range(0, children.size() - 1);
        children[index].length_form = LENGTH_FORM_83;
        fault_text = $sformatf("0x83 length on tag 0x%02h", children[index].tag);
      end
      FAULT_UNKNOWN_TAG: begin
        index = $urandom_range(0, children.size() - 1);
        children.insert(index, tlv(8'h8C + 8'($urandom_range(0, 3)), single(8'h01)));
        fault_text = "unknown tag";
      end
      FAULT_PDU_TAG: begin
        pdu_tag = ($urandom_range(0, 1) == 0) ? 8'h62 : 8'h30;
        fault_text = $sformatf("goosePdu tag 0x%02h", pdu_tag);
      end
      FAULT_MISSING: begin
        do
        index = $urandom_range(0, children.size() - 1);
        while (!dmp_ref_model_pkg::field_mandatory(
            dmp_ref_model_pkg::field_index(children[index].tag)
        ));
        fault_text = $sformatf("tag 0x%02h removed", children[index].tag);
        children.delete(index);
      end
      FAULT_ORDER: begin
        index = $urandom_range(0, children.size() - 2);
        moved = children[index];
        children[index] = children[index+1];
        children[index+1] = moved;
        fault_text =
            $sformatf("tags 0x%02h and 0x%02h swapped", children[index+1].tag, children[index].tag);
      end
      FAULT_DUPLICATE: begin
        index = $urandom_range(0, children.size() - 1);
        children.insert(index, tlv(children[index].tag, children[index].content));
        fault_text = $sformatf("tag 0x%02h repeated", children[index].tag);
      end
      FAULT_INT_SIZE: begin
        other = $urandom_range(0, 3);
        index =
            find_child((other == 0) ? 8'h81 : (other == 1) ? 8'h85 : (other == 2) ? 8'h86 : 8'h88);
        if ($urandom_range(0, 1) == 0) children[index].content.delete();
        else children[index].content = encode_unsigned(32'd1, 6);
        fault_text = $sformatf("integer size %0d on tag 0x%02h", children[index].content.size(),
                               children[index].tag);
      end
      FAULT_INT_NO_ZERO: begin
        index = find_child(8'h85);
        children[index].content = encode_unsigned(32'h0000_0001, 5);
        children[index].content[0] = 8'h01;
        fault_text = "five-octet stNum without a leading zero";
      end
      FAULT_BOOL_SIZE: begin
        index = find_child(8'h86) + 1;
        children.insert(index, tlv(8'h87, encode_unsigned(32'd0, 2)));
        fault_text = "two-octet simulation";
      end
      FAULT_CHILD_OVERRUN: begin
        index = children.size() - 1;
        children[index].length_delta = 1 + $urandom_range(0, 2);
        fault_text = "allData longer than the goosePdu";
      end
      default: ;
    endcase
  endfunction
endclass
