// Frames at and past the 65,535-octet limit

class corner_traffic_long_frames extends dmp_corner_test;
  localparam int LONGEST = 65535;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // Frame of a stream whose allData fills it to exactly size octets
  function dmp_ied_frame sized(dmp_ied_frame stream, bit [31:0] sq_num, int size);
    dmp_ied_frame frame = counters(stream, 32'd1, sq_num, 32'd60000);
    int index;
    int missing;
    int triples;
    int rest;
    frame.pad_to = 0;
    frame.build_children();
    index = frame.find_child(TAG_ALL_DATA);
    frame.children[index].form = FORM_82;
    frame.pdu_form = FORM_82;
    frame.encode();
    missing = size - frame.octets.size();
    triples = missing / 3;
    rest = missing % 3;

    // Boolean entries, and one octet string of two or three octets for the rest
    if (rest != 0) triples--;
    for (int i = 0; i < triples; i++)
    frame.children[index].content = {frame.children[index].content, 8'h83, 8'h01, 8'(i)};
    if (rest != 0) begin
      frame.children[index].content = {frame.children[index].content, 8'h89, 8'(rest + 1)};
      for (int i = 0; i <= rest; i++) frame.children[index].content.push_back(8'h00);
    end
    frame.encode();
    if (frame.octets.size() != size)
      error($sformatf("sized frame has %0d octets, wanted %0d", frame.octets.size(), size));
    return frame;
  endfunction

  // Non-GOOSE frame of exactly size octets
  function ied_octets_t other_frame(int size);
    dmp_ied_frame frame = make_stream(69);
    frame.ether_type = 16'h0800;
    frame.pad_to = size;
    return frame.serialize();
  endfunction

  // Header Length 0xFFFF with every length consistent, in a frame of the longest size
  function dmp_ied_frame apdu_past_end(dmp_ied_frame stream);
    dmp_ied_frame frame = sized(stream, 32'd1, LONGEST);
    int extra = frame.header_offset + 16'hFFFF - LONGEST;
    frame.header_length_delta = extra;
    frame.pdu_length_delta = extra;
    frame.children[frame.find_child(TAG_ALL_DATA)].length_delta = extra;
    frame.encode();
    if ({frame.octets[frame.header_offset+2], frame.octets[frame.header_offset+3]} != 16'hFFFF)
      error("header Length is not 0xFFFF");
    return frame;
  endfunction

  // Frame with its tlast in a chosen cycle and the reason worked out by hand
  function dmp_tap_job plan(int port, ied_octets_t octets, longint tlast, int expected, string text,
                            bit ber_clean = 1'b1);
    planned_frame_t entry;
    dmp_tap_job job = send_at(port, octets, tlast, ber_clean, text);
    entry.port = port;
    entry.t0 = tlast;
    entry.expected = expected;
    entry.text = text;
    plans.push_back(entry);
    note($sformatf("port %0d: %0d octets, %s", port, octets.size(), text));
    return job;
  endfunction

  task body();
    dmp_ied_frame streams[6];
    dmp_ied_frame frame;
    dmp_tap_job job;
    longint tlast;

    for (int i = 0; i < 6; i++) begin
      streams[i] = make_stream(60 + i, i[0]);
      subscribe(streams[i], 620 + i, 32'd1);
    end
    reader_enabled = 1'b1;

    // Longest frames, one octet or two past them, and a Length past the frame
    tlast = vif.cycle + LONGEST / 2 + 200;
    void'(plan(
        0,
        sized(
            streams[0], 32'd1, LONGEST
        ).serialize(),
        tlast,
        REASON_INITIAL,
        "untagged GOOSE frame of 65,535 octets"
    ));
    void'(plan(
        1,
        sized(
            streams[1], 32'd1, LONGEST
        ).serialize(),
        tlast + 1,
        REASON_INITIAL,
        "tagged GOOSE frame of 65,535 octets"
    ));
    frame = sized(streams[2], 32'd1, LONGEST);
    frame.fcs_octets = 1;
    void'(plan(
        2,
        frame.serialize(),
        tlast + 2,
        REASON_MAC_ERROR,
        "GOOSE APDU of 65,535 octets and one more octet"
    ));
    frame = sized(streams[3], 32'd1, LONGEST);
    frame.fcs_octets = 2;
    void'(plan(
        3,
        frame.serialize(),
        tlast + 3,
        REASON_MAC_ERROR,
        "tagged GOOSE APDU of 65,535 octets and two more octets"
    ));
    void'(plan(4, other_frame(LONGEST), tlast, REASON_NON_GOOSE, "IPv4 frame of 65,535 octets"));
    void'(plan(
        5, other_frame(LONGEST + 1), tlast + 7, REASON_MAC_ERROR, "IPv4 frame of 65,536 octets"
    ));
    void'(plan(
        6,
        apdu_past_end(
            streams[4]
        ).serialize(),
        tlast + 5,
        REASON_TRUNCATED,
        "untagged Length 0xFFFF in a frame of 65,535 octets"
    ));
    void'(plan(
        7,
        apdu_past_end(
            streams[5]
        ).serialize(),
        tlast + 6,
        REASON_TRUNCATED,
        "tagged Length 0xFFFF in a frame of 65,535 octets"
    ));
    check_plans();
    note("first batch checked");

    // State after the rejected frames, and rejections inside long frames
    tlast = vif.cycle + LONGEST / 2 + 200;
    void'(plan(
        0,
        sized(
            streams[0], 32'd2, LONGEST
        ).serialize(),
        tlast,
        REASON_RETRANSMISSION,
        "second untagged frame of 65,535 octets"
    ));
    frame = sized(streams[1], 32'd2, LONGEST);
    frame.fcs_octets = 1;
    void'(plan(
        1,
        frame.serialize(),
        tlast - 1,
        REASON_MAC_ERROR,
        "tagged APDU of 65,535 octets and one more octet"
    ));
    void'(plan(
        2,
        sized(
            streams[2], 32'd1, LONGEST
        ).serialize(),
        tlast + 2,
        REASON_INITIAL,
        "untagged frame of 65,535 octets after a MAC error"
    ));
    void'(plan(
        3,
        sized(
            streams[3], 32'd1, LONGEST - 1
        ).serialize(),
        tlast + 3,
        REASON_INITIAL,
        "tagged frame of 65,534 octets after a MAC error"
    ));
    frame = sized(streams[0], 32'd3, LONGEST);
    frame.pdu_length_delta = -1;
    void'(plan(
        4,
        frame.serialize(),
        tlast + 4,
        REASON_BAD_LENGTH,
        "goosePdu length 0x82 form one short in 65,535 octets"
    ));
    frame = sized(streams[4], 32'd1, LONGEST - 1);
    job = plan(
        5,
        frame.serialize(),
        tlast + 5,
        REASON_MAC_ERROR,
        "frame of 65,534 octets with tuser on its last beat"
    );
    job.tuser_beat = job.beats() - 1;
    void'(plan(
        6,
        sized(
            streams[4], 32'd1, LONGEST
        ).serialize(),
        tlast + 6,
        REASON_INITIAL,
        "frame of 65,535 octets after a TRUNCATED and a MAC error"
    ));
    void'(plan(
        7,
        sized(
            streams[1], 32'd2, LONGEST
        ).serialize(),
        tlast + 7,
        REASON_RETRANSMISSION,
        "tagged frame of 65,535 octets after a MAC error"
    ));
    check_plans();
    note("second batch checked");
    quiesce();
  endtask
endclass
