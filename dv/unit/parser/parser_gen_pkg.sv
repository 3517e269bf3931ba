// Frame generator for the parser testbench

package parser_gen_pkg;

  typedef byte unsigned octet_q_t[$];

  // Malformations the generator can apply
  typedef enum int {
    DEFECT_NONE,
    DEFECT_TRUNCATE,
    DEFECT_LENGTH_BELOW_8,
    DEFECT_LENGTH_8,
    DEFECT_APDU_MISMATCH,
    DEFECT_PDU_LENGTH,
    DEFECT_CHILD_OVERRUN,
    DEFECT_CHILD_LENGTH,
    DEFECT_UNSUPPORTED_LENGTH,
    DEFECT_PDU_TAG,
    DEFECT_UNKNOWN_TAG,
    DEFECT_SWAP,
    DEFECT_DUPLICATE,
    DEFECT_DROP,
    DEFECT_INTEGER_SIZE,
    DEFECT_INTEGER_LEADING,
    DEFECT_BOOLEAN_SIZE,
    DEFECT_TUSER,
    DEFECT_KEEP,
    DEFECT_NON_GOOSE,
    DEFECT_DOUBLE_TAG,
    DEFECT_LENGTH_PAST_END,
    DEFECT_COUNT
  } defect_e;

  // One frame as the tap carries it
  class parser_frame;
    octet_q_t       octets;
    int             tuser_beat = -1;
    int             keep_beat  = -1;
    logic     [1:0] keep_value = 2'b11;
    defect_e        defect     = DEFECT_NONE;

    function int beats();
      return (octets.size() + 1) / 2;
    endfunction
  endclass

  // One goosePdu child
  class goose_tlv;
    byte unsigned tag;
    octet_q_t     content;
    int           form;
    int           declared;

    function new(byte unsigned tag_octet);
      tag = tag_octet;
      form = -1;
      declared = -1;
    endfunction

    // Encode a length in the requested form, or the shortest one that fits
    static function void put_length(ref octet_q_t out, input int length, input int form);
      int use_form = form;
      if (use_form < 0) begin
        use_form = $urandom_range(0, 9) < 7 ? 0 : $urandom_range(1, 2);
      end
      if (use_form == 0 && length > 127) use_form = 1;
      if (use_form == 1 && length > 255) use_form = 2;
      case (use_form)
        0: out.push_back(8'(length));
        1: begin
          out.push_back(8'h81);
          out.push_back(8'(length));
        end
        default: begin
          out.push_back(8'h82);
          out.push_back(8'(length >> 8));
          out.push_back(8'(length));
        end
      endcase
    endfunction

    function void encode(ref octet_q_t out);
      out.push_back(tag);
      put_length(out, declared >= 0 ? declared : content.size(), form);
      foreach (content[k]) out.push_back(content[k]);
    endfunction
  endclass

  class parser_frame_gen;
    int max_string = 24;
    int max_all_data = 48;
    int long_percent = 5;

    // Field values of the last frame built
    logic [47:0] dst_mac;
    logic [11:0] vid;
    logic [15:0] appid;
    bit vlan_tagged;
    goose_tlv children[$];
    int pdu_form;
    int header_octets;

    static function octet_q_t random_octets(int count);
      octet_q_t out;
      for (int k = 0; k < count; k++) out.push_back(8'($urandom));
      return out;
    endfunction

    function int string_length(int limit);
      if ($urandom_range(0, 99) < long_percent) return $urandom_range(120, 300);
      return $urandom_range(0, limit);
    endfunction

    // Integer content of 1 to 5 octets, with a zero first octet when 5
    static function octet_q_t integer_content(logic [31:0] value, int size);
      octet_q_t out;
      if (size == 5) out.push_back(8'h00);
      for (int k = (size == 5 ? 3 : size - 1); k >= 0; k--) out.push_back(8'(value >> (8 * k)));
      return out;
    endfunction

    static function logic [31:0] random_count();
      case ($urandom_range(
          0, 5
      ))
        0: return 0;
        1: return 32'hFFFF_FFFF;
        2: return 32'($urandom_range(0, 255));
        default: return $urandom;
      endcase
    endfunction

    function goose_tlv integer_tlv(byte unsigned tag, logic [31:0] value);
      goose_tlv tlv = new(tag);
      int size = $urandom_range(1, 5);
      tlv.content = integer_content(value, size);
      return tlv;
    endfunction

    function goose_tlv boolean_tlv(byte unsigned tag);
      goose_tlv tlv = new(tag);
      case ($urandom_range(
          0, 3
      ))
        0: tlv.content.push_back(8'h00);
        1: tlv.content.push_back(8'hFF);
        2: tlv.content.push_back(8'h01);
        default: tlv.content.push_back(8'($urandom));
      endcase
      return tlv;
    endfunction

    function goose_tlv skip_tlv(byte unsigned tag, int size);
      goose_tlv tlv = new(tag);
      tlv.content = random_octets(size);
      return tlv;
    endfunction

    // Draw the children of a well-formed goosePdu
    function void draw_children();
      children.delete();
      children.push_back(skip_tlv(8'h80, string_length(max_string)));
      children.push_back(integer_tlv(8'h81, random_count()));
      children.push_back(skip_tlv(8'h82, string_length(max_string)));
      if ($urandom_range(0, 1)) children.push_back(skip_tlv(8'h83, string_length(max_string)));
      children.push_back(skip_tlv(8'h84, $urandom_range(0, 3) == 0 ? $urandom_range(0, 12) : 8));
      children.push_back(integer_tlv(8'h85, random_count()));
      children.push_back(integer_tlv(8'h86, random_count()));
      if ($urandom_range(0, 1)) children.push_back(boolean_tlv(8'h87));
      children.push_back(integer_tlv(8'h88, random_count()));
      if ($urandom_range(0, 1)) children.push_back(boolean_tlv(8'h89));
      children.push_back(skip_tlv(8'h8A, $urandom_range(0, 3)));
      children.push_back(skip_tlv(8'hAB, string_length(max_all_data)));
      pdu_form = -1;
    endfunction

    function void draw_header();
      vlan_tagged = $urandom_range(0, 1);
      case ($urandom_range(
          0, 3
      ))
        0: dst_mac = {$urandom, 16'($urandom)};
        default:
        dst_mac = {32'h010C_CD01, 16'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 7))};
      endcase
      vid   = vlan_tagged ? 12'($urandom) : 12'h000;
      appid = $urandom_range(0, 3) == 0 ? 16'($urandom) : 16'($urandom_range(0, 15));
    endfunction

    // Serialize the current header and children
    function octet_q_t serialize(int length_override, int pdu_declared, byte unsigned pdu_tag,
                                 logic [15:0] ethertype, logic [15:0] inner_type);
      octet_q_t pdu_body;
      octet_q_t pdu;
      octet_q_t out;
      int length;
      foreach (children[k]) children[k].encode(pdu_body);
      pdu.push_back(pdu_tag);
      goose_tlv::put_length(pdu, pdu_declared >= 0 ? pdu_declared : pdu_body.size(), pdu_form);
      foreach (pdu_body[k]) pdu.push_back(pdu_body[k]);
      length = length_override >= 0 ? length_override : 8 + pdu.size();

      for (int k = 5; k >= 0; k--) out.push_back(8'(dst_mac >> (8 * k)));
      for (int k = 0; k < 6; k++) out.push_back(8'($urandom));
      if (vlan_tagged) begin
        out.push_back(8'h81);
        out.push_back(8'h00);
        out.push_back({3'($urandom), 1'($urandom), vid[11:8]});
        out.push_back(vid[7:0]);
        out.push_back(inner_type[15:8]);
        out.push_back(inner_type[7:0]);
      end else begin
        out.push_back(ethertype[15:8]);
        out.push_back(ethertype[7:0]);
      end
      header_octets = out.size();
      out.push_back(appid[15:8]);
      out.push_back(appid[7:0]);
      out.push_back(8'(length >> 8));
      out.push_back(8'(length));
      for (int k = 0; k < 4; k++) out.push_back($urandom_range(0, 3) == 0 ? 8'($urandom) : 8'h00);
      foreach (pdu[k]) out.push_back(pdu[k]);
      return out;
    endfunction

    // Append padding or FCS-like octets
    function void add_trailer(ref octet_q_t out);
      int count = 0;
      case ($urandom_range(
          0, 3
      ))
        0: count = 0;
        1: count = 4;
        2: count = $urandom_range(1, 20);
        default: count = (out.size() < 60) ? 60 - out.size() + 4 : $urandom_range(0, 5);
      endcase
      for (int k = 0; k < count; k++) out.push_back($urandom_range(0, 1) ? 8'h00 : 8'($urandom));
    endfunction

    function parser_frame valid_frame();
      parser_frame frame = new();
      draw_header();
      draw_children();
      if ($urandom_range(0, 4) == 0) pdu_form = $urandom_range(0, 2);
      frame.octets = serialize(-1, -1, 8'h61, 16'h88B8, 16'h88B8);
      add_trailer(frame.octets);
      return frame;
    endfunction

    function parser_frame non_goose_frame();
      parser_frame frame = new();
      logic [15:0] ethertype;
      draw_header();
      draw_children();
      do
      ethertype = $urandom_range(0, 1) ? 16'($urandom) : 16'h0800;
      while (ethertype == 16'h88B8 || ethertype == 16'h8100);
      frame.octets = serialize(-1, -1, 8'h61, ethertype, ethertype);
      add_trailer(frame.octets);
      frame.defect = DEFECT_NON_GOOSE;
      return frame;
    endfunction

    // Random octets, mostly short
    function parser_frame junk_frame(int max_octets);
      parser_frame frame = new();
      frame.octets = random_octets($urandom_range(1, max_octets));
      if (frame.octets.size() > 13 && $urandom_range(0, 1)) begin
        frame.octets[12] = 8'h88;
        frame.octets[13] = 8'hB8;
      end
      return frame;
    endfunction

    static function int length_octets(byte unsigned first);
      if (first == 8'h81) return 2;
      if (first == 8'h82) return 3;
      return 1;
    endfunction

    function int pick_child(bit want_integer, bit want_boolean);
      int candidates[$];
      foreach (children[k]) begin
        byte unsigned tag = children[k].tag;
        bit is_integer = tag == 8'h81 || tag == 8'h85 || tag == 8'h86 || tag == 8'h88;
        bit is_boolean = tag == 8'h87 || tag == 8'h89;
        if ((!want_integer || is_integer) && (!want_boolean || is_boolean)) candidates.push_back(k);
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(0, candidates.size()-1)];
    endfunction

    // Build a frame with one defect
    function parser_frame defect_frame(defect_e defect);
      parser_frame frame = new();
      int length_override = -1;
      int pdu_declared = -1;
      byte unsigned pdu_tag = 8'h61;
      logic [15:0] ethertype = 16'h88B8;
      logic [15:0] inner_type = 16'h88B8;
      int index;
      octet_q_t pdu_body;
      int end_offset;
      bit cut_short = 0;

      draw_header();
      draw_children();
      frame.defect = defect;
      case (defect)
        DEFECT_LENGTH_BELOW_8: length_override = $urandom_range(0, 7);
        DEFECT_LENGTH_8: length_override = 8;
        DEFECT_PDU_LENGTH: begin
          foreach (children[k]) children[k].encode(pdu_body);
          pdu_declared = pdu_body.size() + ($urandom_range(0, 1) ? 1 : -1) * $urandom_range(1, 6);
          if (pdu_declared < 0) pdu_declared = 0;
        end
        DEFECT_CHILD_OVERRUN: begin
          index = children.size() - 1;
          children[index].declared = children[index].content.size() + $urandom_range(1, 300);
        end
        DEFECT_CHILD_LENGTH: begin
          index = $urandom_range(0, children.size() - 1);
          children[index].declared = $urandom_range(0, children[index].content.size() + 4);
        end
        DEFECT_PDU_TAG: begin
          do pdu_tag = 8'($urandom); while (pdu_tag == 8'h61);
        end
        DEFECT_UNKNOWN_TAG: begin
          byte unsigned tag;
          do tag = 8'($urandom); while ((tag >= 8'h80 && tag <= 8'h8A) || tag == 8'hAB);
          children[$urandom_range(0, children.size()-1)].tag = tag;
        end
        DEFECT_SWAP: begin
          goose_tlv held;
          index = $urandom_range(0, children.size() - 2);
          held = children[index];
          children[index] = children[index+1];
          children[index+1] = held;
        end
        DEFECT_DUPLICATE: begin
          index = $urandom_range(0, children.size() - 1);
          children.insert(index, children[index]);
        end
        DEFECT_DROP: begin
          int mandatory[$];
          foreach (children[k]) begin
            if (!(children[k].tag inside {8'h83, 8'h87, 8'h89})) mandatory.push_back(k);
          end
          // Drop allData from a frame that ends on the goosePdu end, or any mandatory child
          if ($urandom_range(0, 2) == 0) begin
            children.delete(children.size() - 1);
            cut_short = 1;
          end else begin
            children.delete(mandatory[$urandom_range(0, mandatory.size()-1)]);
          end
        end
        DEFECT_INTEGER_SIZE: begin
          index = pick_child(1, 0);
          children[index].content =
              random_octets($urandom_range(0, 3) == 0 ? 0 : $urandom_range(6, 9));
        end
        DEFECT_INTEGER_LEADING: begin
          index = pick_child(1, 0);
          children[index].content = random_octets(5);
          children[index].content[0] = 8'($urandom_range(1, 255));
        end
        DEFECT_BOOLEAN_SIZE: begin
          index = pick_child(0, 1);
          if (index < 0) begin
            goose_tlv flag_tlv;
            flag_tlv = new(8'h87);
            foreach (children[k]) if (children[k].tag == 8'h86) index = k + 1;
            children.insert(index, flag_tlv);
          end
          children[index].content = random_octets($urandom_range(0, 1) ? 0 : $urandom_range(2, 3));
        end
        DEFECT_NON_GOOSE: begin
          vlan_tagged = 0;
          do ethertype = 16'($urandom); while (ethertype == 16'h88B8 || ethertype == 16'h8100);
        end
        DEFECT_DOUBLE_TAG: begin
          vlan_tagged = 1;
          inner_type  = $urandom_range(0, 1) ? 16'h8100 : 16'($urandom);
          if (inner_type == 16'h88B8) inner_type = 16'h0800;
        end
        default: ;
      endcase

      // End the goosePdu or the APDU on a tag or inside the length that follows it
      if (defect == DEFECT_LENGTH_PAST_END) begin
        int tag_offset = 0;
        int pdu_header;
        foreach (children[k]) children[k].form = 0;
        pdu_form = 0;
        index = $urandom_range(0, children.size() - 1);
        for (int k = 0; k < index; k++) begin
          octet_q_t encoded;
          children[k].encode(encoded);
          tag_offset += encoded.size();
        end
        end_offset = tag_offset + 1 + $urandom_range(0, 1) * $urandom_range(0, 2);
        if ($urandom_range(0, 3) == 0) begin
          length_override = 8 + $urandom_range(1, 2);
          end_offset = length_override;
        end else begin
          pdu_declared = end_offset;
          pdu_header = 1 + (end_offset < 128 ? 1 : (end_offset < 256 ? 2 : 3));
          length_override = 8 + pdu_header + end_offset;
          end_offset = length_override;
        end
      end

      frame.octets = serialize(length_override, pdu_declared, pdu_tag, ethertype, inner_type);

      // Put an odd length octet right after that end, or stop the frame there
      if (defect == DEFECT_LENGTH_PAST_END) begin
        int past_end = header_octets + end_offset;
        case ($urandom_range(
            0, 3
        ))
          0: frame.octets[past_end] = $urandom_range(0, 1) ? 8'h80 : 8'($urandom_range('h83, 'hFF));
          1: frame.octets[past_end] = $urandom_range(0, 1) ? 8'h81 : 8'h82;
          default: ;
        endcase
        if ($urandom_range(0, 1)) begin
          int last = past_end + $urandom_range(0, 2);
          if (last >= frame.octets.size()) last = frame.octets.size() - 1;
          frame.octets = frame.octets[0:last];
          cut_short = 1;
        end
      end

      // Move the APDU end off the goosePdu end
      if (defect == DEFECT_APDU_MISMATCH) begin
        int length = {frame.octets[header_octets+2], frame.octets[header_octets+3]};
        length += ($urandom_range(0, 1) ? 1 : -1) * $urandom_range(1, 6);
        if (length < 9) length = 9;
        frame.octets[header_octets+2] = 8'(length >> 8);
        frame.octets[header_octets+3] = 8'(length);
      end

      // Replace one length octet with an indefinite or long form
      if (defect == DEFECT_UNSUPPORTED_LENGTH) begin
        int positions[$];
        int pos = header_octets + 8;
        positions.push_back(pos + 1);
        pos += 1 + length_octets(frame.octets[pos+1]);
        foreach (children[k]) begin
          positions.push_back(pos + 1);
          pos += 1 + length_octets(frame.octets[pos+1]) + children[k].content.size();
        end
        index = positions[$urandom_range(0, positions.size()-1)];
        frame.octets[index] = $urandom_range(0, 2) == 0 ? 8'h80 : 8'($urandom_range('h83, 'hFF));
      end

      // Cut a frame short of its APDU end
      if (defect == DEFECT_TRUNCATE) begin
        frame.octets = frame.octets[0:$urandom_range(0, frame.octets.size()-2)];
      end else if (!cut_short) begin
        add_trailer(frame.octets);
      end

      if (defect == DEFECT_TUSER) frame.tuser_beat = $urandom_range(0, frame.beats() - 1);
      if (defect == DEFECT_KEEP) begin
        frame.keep_beat = $urandom_range(0, frame.beats() - 1);
        if (frame.keep_beat == frame.beats() - 1) begin
          frame.keep_value = $urandom_range(0, 1) ? 2'b00 : 2'b10;
        end else begin
          frame.keep_value = 2'($urandom_range(0, 2));
        end
      end
      return frame;
    endfunction

    // The octet count up to the APDU end of a frame built by valid_frame
    function int apdu_end(parser_frame frame);
      int length = {frame.octets[header_octets+2], frame.octets[header_octets+3]};
      return header_octets + length;
    endfunction

  endclass

endpackage
