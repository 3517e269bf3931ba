// Frames cut short

class corner_truncated extends dmp_corner_test;
  int cuts;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // Cut a frame after the given number of octets and expect TRUNCATED
  task cut(int port, ied_octets_t whole, int length, string where);
    ied_octets_t octets = whole;
    string text = $sformatf("cut to %0d octets %s", length, where);
    while (octets.size() > length) void'(octets.pop_back());
    cuts++;
    expect_parse(octets, 1'b0, REASON_TRUNCATED, text);
    expect_verdict(port, octets, REASON_TRUNCATED, text, 1'b0, 1'b0);
  endtask

  task body();
    dmp_ied_frame streams[3];
    dmp_ied_frame frame;
    dmp_ied_tlv item;
    ied_octets_t whole;
    ied_octets_t octets;
    int port;
    int sq_num;

    // Untagged, tagged, and tagged with long length forms
    for (int i = 0; i < 3; i++) begin
      streams[i] = make_stream(10 + i, i != 0);
      streams[i].has_go_id = 1'b1;
      streams[i].has_simulation = 1'b1;
      streams[i].has_ndscom = 1'b1;
      subscribe(streams[i], 110 + i, 32'd1);
    end
    streams[2].num_entries = 60;
    reader_enabled = 1'b1;

    for (int i = 0; i < 3; i++) begin
      frame = counters(streams[i], 32'd1, 32'(sq_num++), 32'd8000);
      frame.build_children();
      if (i == 2) begin
        frame.children[frame.find_child(TAG_DAT_SET)].form = FORM_81;
        frame.children[frame.find_child(TAG_ST_NUM)].form = FORM_82;
        frame.pdu_form = FORM_82;
      end
      frame.pad_to = 0;
      frame.encode();
      whole = frame.octets;
      note($sformatf("frame %0d: %0d octets, goosePdu at %0d", i, whole.size(), frame.pdu_offset));

      // Ethernet header and tag
      foreach (whole[k]) begin
        if (k >= frame.header_offset) break;
        if (k == 0) continue;
        cut(port++ % NUM_PORTS, whole, k, "in the Ethernet header");
      end

      // GOOSE header, goosePdu tag and length
      for (int k = frame.header_offset; k <= frame.pdu_offset + 1; k++) begin
        cut(port++ % NUM_PORTS, whole, k, "in the GOOSE header");
      end
      if (frame.pdu_form == FORM_82) begin
        cut(port++ % NUM_PORTS, whole, frame.pdu_offset + 2, "in the goosePdu length");
        cut(port++ % NUM_PORTS, whole, frame.pdu_offset + 3, "in the goosePdu length");
      end

      // Every TLV: after its tag, in its length, before and inside its content, at its end
      foreach (frame.children[c]) begin
        item = frame.children[c];
        cut(port++ % NUM_PORTS, whole, item.tag_offset + 1, $sformatf("after tag 0x%02h", item.tag
            ));
        for (int k = item.tag_offset + 2; k < item.value_offset; k++)
        cut(port++ % NUM_PORTS, whole, k, $sformatf("in the length of 0x%02h", item.tag));
        if (item.value_offset > item.tag_offset + 1 && item.end_offset > item.value_offset)
          cut(port++ % NUM_PORTS, whole, item.value_offset, $sformatf(
              "before the content of 0x%02h", item.tag));
        if (item.end_offset - item.value_offset > 1)
          cut(port++ % NUM_PORTS, whole, (item.value_offset + item.end_offset) / 2, $sformatf(
              "inside the content of 0x%02h", item.tag));
        if (item.end_offset < whole.size())
          cut(port++ % NUM_PORTS, whole, item.end_offset, $sformatf(
              "after the content of 0x%02h", item.tag));
      end

      // The whole frame, unpadded, is accepted
      expect_verdict(port++ % NUM_PORTS, whole, REASON_INITIAL, "whole frame");
      octets = whole;
      void'(octets.pop_back());
      expect_verdict(port++ % NUM_PORTS, octets, REASON_MAC_ERROR, "cut frame with a MAC error",
                     1'b1, 1'b0);
      note($sformatf("frame %0d: cuts done, %0d frames so far", i, frames_sent));
    end

    // A non-GOOSE frame that ends right after its EtherType
    frame = make_stream(13);
    frame.ether_type = 16'h0800;
    frame.pad_to = 0;
    frame.encode();
    whole = frame.octets;
    while (whole.size() > 14) void'(whole.pop_back());
    expect_verdict(0, whole, REASON_NON_GOOSE, "IPv4 header missing", 1'b0, 1'b0);
    quiesce();
    note($sformatf("%0d truncated frames checked", cuts));
  endtask
endclass
