// Frame generator for the parser testbench

package hsr_parser_gen_pkg;
  import dmp_hsr_pkg::*;

  typedef byte unsigned octet_q_t[$];

  typedef enum int {
    FRAME_HSR,
    FRAME_PRP,
    FRAME_PLAIN,
    FRAME_RUNT
  } frame_kind_e;

  typedef enum int {
    DA_KIND_UNICAST,
    DA_KIND_MULTICAST,
    DA_KIND_LINK_LOCAL,
    DA_KIND_SUPERVISION,
    DA_KIND_LINK_LOCAL_MISS,
    DA_KIND_SUPERVISION_MISS
  } da_kind_e;

  // What to build
  typedef struct {
    frame_kind_e kind;
    da_kind_e    da_kind;
    bit          vlan;
    bit          fcs;
    bit          bad_lsdu;
    bit          wrong_lan;
    bit          bad_suffix;
    bit          mac_error;
    int          payload;
    int          cut;
    int unsigned port;
  } frame_spec_t;

  // One frame as the tap carries it
  class hsr_parser_frame;
    octet_q_t octets;
    bit       mac_error;
    string    label;
  endclass

  function automatic void put_word(ref octet_q_t octets, input logic [15:0] word);
    octets.push_back(word[15:8]);
    octets.push_back(word[7:0]);
  endfunction

  function automatic void put_random(ref octet_q_t octets, input int count);
    for (int index = 0; index < count; index++) octets.push_back(8'($urandom));
  endfunction

  // Payload length, mostly short with a tail of long frames
  function automatic int random_payload();
    int pick = $urandom_range(0, 99);
    if (pick < 60) return $urandom_range(0, 50);
    if (pick < 90) return $urandom_range(46, 200);
    return $urandom_range(200, 1500);
  endfunction

  function automatic frame_spec_t random_spec(int unsigned port, bit fcs);
    frame_spec_t spec;
    int pick = $urandom_range(0, 99);
    spec.port = port;
    spec.kind = pick < 40 ? FRAME_HSR : pick < 75 ? FRAME_PRP : pick < 95 ? FRAME_PLAIN : FRAME_RUNT;
    spec.da_kind = da_kind_e'($urandom_range(0, 5));
    spec.vlan = $urandom_range(0, 3) == 0;
    spec.fcs = fcs;
    spec.bad_lsdu = $urandom_range(0, 9) == 0;
    spec.wrong_lan = $urandom_range(0, 9) == 0;
    spec.bad_suffix = $urandom_range(0, 19) == 0;
    spec.mac_error = $urandom_range(0, 14) == 0;
    spec.payload = random_payload();
    spec.cut = $urandom_range(0, 9) == 0 ? $urandom_range(1, 34) : 0;
    return spec;
  endfunction

  function automatic hsr_parser_frame build(frame_spec_t spec);
    hsr_parser_frame frame = new();
    octet_q_t octets;
    int v = spec.vlan ? 4 : 0;
    int info_index;
    logic [11:0] lsdu;
    logic [3:0] lan;

    // Destination
    case (spec.da_kind)
      DA_KIND_UNICAST: begin
        octets.push_back(8'($urandom) & 8'hFE);
        put_random(octets, 5);
      end
      DA_KIND_MULTICAST: begin
        octets.push_back(8'($urandom) | 8'h01);
        put_random(octets, 5);
      end
      DA_KIND_LINK_LOCAL: begin
        put_word(octets, 16'h0180);
        put_word(octets, 16'hC200);
        octets.push_back(8'h00);
        octets.push_back(8'($urandom_range(0, 15)));
      end
      DA_KIND_SUPERVISION: begin
        put_word(octets, 16'h0115);
        put_word(octets, 16'h4E00);
        octets.push_back(8'h01);
        octets.push_back(8'($urandom));
      end
      DA_KIND_LINK_LOCAL_MISS: begin
        put_word(octets, 16'h0180);
        put_word(octets, 16'hC200);
        octets.push_back($urandom_range(0, 1) != 0 ? 8'h01 : 8'h00);
        octets.push_back(8'($urandom_range(16, 255)));
      end
      default: begin
        put_word(octets, 16'h0115);
        put_word(octets, 16'h4E00);
        octets.push_back(8'($urandom_range(2, 255)));
        octets.push_back(8'($urandom));
      end
    endcase

    // Source and the optional 802.1Q tag
    put_random(octets, 6);
    if (spec.vlan) begin
      put_word(octets, TPID_VLAN);
      put_word(octets, 16'($urandom));
    end

    case (spec.kind)
      FRAME_HSR: begin
        put_word(octets, ETHERTYPE_HSR);
        info_index = octets.size();
        put_word(octets, 16'($urandom));
        put_word(octets, 16'($urandom));
        put_word(octets, 16'h88B8);
        put_random(octets, spec.payload);
        lsdu = 12'(octets.size() - 14 - v);
        if (spec.bad_lsdu) lsdu = lsdu + 12'($urandom_range(1, 4095));
        octets[info_index] = {octets[info_index][7:4], lsdu[11:8]};
        octets[info_index+1] = lsdu[7:0];
        frame.label = spec.vlan ? "hsr-vlan" : "hsr";
      end
      FRAME_PRP: begin
        put_word(octets, 16'h88B8);
        put_random(octets, spec.payload);
        put_word(octets, 16'($urandom));
        lsdu = 12'(octets.size() + 4 - 14 - v);
        if (spec.bad_lsdu) lsdu = lsdu + 12'($urandom_range(1, 4095));
        lan = (spec.port == PORT_B) != spec.wrong_lan ? LAN_ID_B : LAN_ID_A;
        put_word(octets, {lan, lsdu});
        put_word(octets, spec.bad_suffix ? PRP_SUFFIX ^ 16'($urandom_range(1, 65535)) : PRP_SUFFIX);
        frame.label = spec.vlan ? "prp-vlan" : "prp";
      end
      FRAME_PLAIN: begin
        put_word(octets, 16'h0800);
        put_random(octets, spec.payload);
        frame.label = spec.vlan ? "plain-vlan" : "plain";
      end
      default: begin
        octets.delete();
        put_random(octets, $urandom_range(1, 13));
        frame.label = "runt";
      end
    endcase

    if (spec.fcs) put_random(octets, FCS_OCTETS);
    if (spec.cut > 0 && spec.cut < octets.size()) begin
      octets = octets[0:spec.cut-1];
      frame.label = {frame.label, "-cut"};
    end
    frame.octets = octets;
    frame.mac_error = spec.mac_error;
    return frame;
  endfunction

endpackage
