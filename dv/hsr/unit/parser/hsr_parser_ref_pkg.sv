// Parser reference model

package hsr_parser_ref_pkg;
  import dmp_hsr_pkg::*;

  typedef byte unsigned octet_q_t[$];

  // Expected descriptors, with the cycle they must show in
  typedef struct {
    longint             due;
    dmp_hsr_head_desc_t desc;
  } head_expect_t;

  typedef struct {
    longint            due;
    dmp_hsr_end_desc_t desc;
  } end_expect_t;

  // CRC-10 by long division of the message times x^10
  function automatic logic [9:0] ref_crc10(input logic [53:0] message);
    logic [63:0] dividend;
    logic [10:0] divisor;
    divisor  = 11'h633;
    dividend = {message, 10'b0};
    for (int top = 63; top >= 10; top--) begin
      if (dividend[top]) dividend[top-:11] = dividend[top-:11] ^ divisor;
    end
    return dividend[9:0];
  endfunction

  function automatic logic [9:0] ref_bucket(input logic [47:0] sa, input logic [15:0] seq);
    return ref_crc10({sa, seq[15:10]}) ^ seq[9:0];
  endfunction

  // Octet k of the frame, or 0 past its end
  function automatic byte unsigned octet_at(const ref octet_q_t octets, input int index);
    return index < octets.size() ? octets[index] : 8'h00;
  endfunction

  function automatic logic [15:0] word_at(const ref octet_q_t octets, input int index);
    return {octet_at(octets, index), octet_at(octets, index + 1)};
  endfunction

  // DA class, from the whole DA only
  function automatic dmp_hsr_da_class_e da_class_of(const ref octet_q_t octets);
    logic [47:0] da;
    if (octets.size() >= 6) begin
      for (int index = 0; index < 6; index++) da = {da[39:0], octets[index]};
      if (da[47:8] == 40'h01_15_4E_00_01) return DA_SUPERVISION;
      if (da >= 48'h01_80_C2_00_00_00 && da <= 48'h01_80_C2_00_00_0F) return DA_LINK_LOCAL;
    end
    return octets[0][0] ? DA_MULTICAST : DA_UNICAST;
  endfunction

  // One tap of the parser, fed one sampled cycle at a time
  class hsr_parser_ref;
    int unsigned  port;
    bit           in_frame;
    bit           accepted;
    bit           parity;
    bit           head_sent;
    bit           head_checked;
    octet_q_t     octets;
    longint       last_head;
    longint       last_end;
    head_expect_t heads          [$];
    end_expect_t  ends           [$];
    longint       overruns       [$];

    // Tallies of what the model expected
    int           head_count;
    int           end_count;
    int           drop_count;
    int           ignored_frames;

    function new(int unsigned port_id);
      port = port_id;
      reset();
    endfunction

    function void reset();
      in_frame = 0;
      accepted = 0;
      parity = 0;
      head_sent = 0;
      octets.delete();
      last_head = -1000;
      last_end  = -1000;
      heads.delete();
      ends.delete();
      overruns.delete();
    endfunction

    // Header offsets of the frame so far
    function int vlan_octets();
      return (octets.size() >= 14 && word_at(octets, 12) == TPID_VLAN) ? 4 : 0;
    endfunction

    function bit hsr_tagged();
      int v = vlan_octets();
      return octets.size() >= 14 + v && word_at(octets, 12 + v) == ETHERTYPE_HSR;
    endfunction

    function logic [47:0] sa_of();
      logic [47:0] sa = '0;
      for (int index = 6; index < 12; index++) sa = {sa[39:0], octet_at(octets, index)};
      return sa;
    endfunction

    // Head descriptor once the frame holds octet 17 + V
    function void check_head(longint cycle, int octets_before, dmp_hsr_config_t settings);
      int v = vlan_octets();
      dmp_hsr_head_desc_t desc;
      if (port == PORT_I || !accepted || head_checked) return;
      if (!(octets_before < 18 + v && octets.size() >= 18 + v)) return;
      head_checked = 1;
      if (!hsr_tagged() || settings.mode != MODE_HSR || !settings.cut_through) return;
      if (cycle - last_head < longint'(TAP_MIN_SPACING)) begin
        overruns.push_back(cycle + 2);
        drop_count++;
        return;
      end
      last_head = cycle;
      head_sent = 1;
      desc = '0;
      desc.sa = sa_of();
      desc.seq = word_at(octets, 16 + v);
      desc.bucket = ref_bucket(desc.sa, desc.seq);
      desc.path = octets[14+v][7:4];
      desc.da_class = da_class_of(octets);
      desc.frame_config.enable = settings.enable;
      desc.frame_config.mode = settings.mode;
      desc.frame_config.cut_through = settings.cut_through;
      desc.frame_parity = parity;
      heads.push_back('{due: cycle + 2, desc: desc});
      head_count++;
    endfunction

    // End descriptor on tlast
    function void finish(longint cycle, dmp_hsr_config_t settings, bit mac_error);
      int frame_end = octets.size();
      int length;
      int v = vlan_octets();
      bit tag_seen = hsr_tagged();
      logic [15:0] tag_info = '0;
      logic [15:0] tag_seq = '0;
      logic [15:0] trailer_seq = '0;
      logic [15:0] trailer_info = '0;
      bit trailer_good = 0;
      dmp_hsr_end_desc_t desc;

      // The frame ends in front of the FCS, and N counts at most 4,095 of its octets
      if (settings.fcs_present) frame_end = frame_end > 4 ? frame_end - 4 : 0;
      length = frame_end > 4095 ? 4095 : frame_end;
      if (tag_seen && octets.size() >= 16 + v) tag_info = word_at(octets, 14 + v);
      if (tag_seen && octets.size() >= 18 + v) tag_seq = word_at(octets, 16 + v);
      if (length >= 20 + v) begin
        trailer_seq = word_at(octets, frame_end - 6);
        trailer_info = word_at(octets, frame_end - 4);
        trailer_good = word_at(octets, frame_end - 2) == PRP_SUFFIX &&
            int'(trailer_info[11:0]) == length - 14 - v;
      end

      desc = '0;
      desc.sa = sa_of();
      desc.sa_hash = ref_crc10({desc.sa, 6'b0});
      desc.path = tag_info[15:12];
      desc.da_class = da_class_of(octets);
      desc.hsr_tagged = tag_seen;
      desc.tag_good = tag_seen && length >= 18 + v && int'(tag_info[11:0]) == length - 14 - v;
      desc.trailer_good = trailer_good;
      desc.mac_error = mac_error;
      desc.head_sent = head_sent;
      desc.frame_config.enable = settings.enable;
      desc.frame_config.mode = settings.mode;
      desc.frame_config.cut_through = settings.cut_through;
      desc.frame_parity = parity;
      if (settings.mode == MODE_HSR) desc.seq = tag_seq;
      else if (trailer_good) desc.seq = trailer_seq;
      desc.bucket = ref_bucket(desc.sa, desc.seq);
      if (trailer_good) desc.lan_id = trailer_info[15:12];
      if (port == PORT_I) desc.lsdu_size = 12'(length + 6 - 14 - v);
      else if (settings.mode == MODE_HSR) desc.lsdu_size = tag_info[11:0];
      else if (trailer_good) desc.lsdu_size = trailer_info[11:0];

      if (cycle - last_end < longint'(TAP_MIN_SPACING)) begin
        overruns.push_back(cycle + 2);
        drop_count++;
        return;
      end
      last_end = cycle;
      ends.push_back('{due: cycle + 2, desc: desc});
      end_count++;
    endfunction

    // One sampled cycle of the tap
    function void cycle_in(longint cycle, bit ready, dmp_hsr_config_t settings, bit tvalid,
                           logic [15:0] tdata, logic [1:0] tkeep, bit tlast, bit tuser);
      int octets_before;
      if (!tvalid) return;
      if (!in_frame) begin
        in_frame = 1;
        accepted = ready;
        octets.delete();
        head_sent = 0;
        head_checked = 0;
        if (ready) parity = !parity;
        else ignored_frames++;
      end
      octets_before = octets.size();
      octets.push_back(tdata[7:0]);
      if (tkeep[1]) octets.push_back(tdata[15:8]);
      check_head(cycle, octets_before, settings);
      if (tlast) begin
        if (accepted) finish(cycle, settings, tuser);
        in_frame = 0;
      end
    endfunction
  endclass

endpackage
