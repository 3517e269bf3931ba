// BER length forms and header Length

class corner_length_forms extends dmp_corner_test;
  dmp_ied_frame stream;
  dmp_ied_frame short_stream;
  int sq_num;
  int accepted[2];
  int port;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // Next frame of the long or the short stream, children built
  function dmp_ied_frame next_frame(bit short_names = 1'b0);
    dmp_ied_frame frame = counters(
        short_names ? short_stream : stream, 32'd1, 32'(++sq_num), 32'd8000
    );
    frame.build_children();
    return frame;
  endfunction

  // Send a frame and check the reason worked out from the specification
  task check(dmp_ied_frame frame, int expected, string text);
    ied_octets_t octets = frame.serialize();
    int index = (frame.appid == short_stream.appid) ? 1 : 0;
    if (expected == PARSE_OK) begin
      expected = (accepted[index] == 0) ? REASON_INITIAL : REASON_RETRANSMISSION;
      accepted[index]++;
    end
    if (expected >= REASON_MAC_ERROR) expect_parse(octets, 1'b0, expected, text);
    expect_verdict(port++ % NUM_PORTS, octets, expected, text, 1'b0, expected < REASON_MAC_ERROR);
  endtask

  task body();
    dmp_ied_frame frame;
    int children;
    length_form_e forms[3] = '{FORM_81, FORM_82, FORM_SHORT};
    byte unsigned raw_octets[4] = '{8'h85, 8'hA0, 8'hFE, 8'hFF};

    stream = make_stream(20, 1'b1);
    stream.has_go_id = 1'b1;
    stream.has_simulation = 1'b1;
    stream.has_ndscom = 1'b1;
    short_stream = make_stream(21);
    short_stream.gocb_ref = "A/LLN0$GO$g";
    short_stream.dat_set = "A/LLN0$d";
    short_stream.num_entries = 1;
    subscribe(stream, 120, 32'd1);
    subscribe(short_stream, 121, 32'd1);
    reader_enabled = 1'b1;
    frame = next_frame();
    children = frame.children.size();

    // Long forms on every child, minimal or not
    for (int c = 0; c < children; c++) begin
      for (int f = 0; f < 2; f++) begin
        frame = next_frame();
        frame.children[c].form = forms[f];
        check(frame, PARSE_OK, $sformatf(
              "%s on child 0x%02h", forms[f].name(), frame.children[c].tag));
      end
    end
    note($sformatf("long forms accepted on %0d children", children));

    // goosePdu length in each form
    foreach (forms[f]) begin
      frame = next_frame(1'b1);
      frame.pdu_form = forms[f];
      check(frame, PARSE_OK, $sformatf("goosePdu length %s", forms[f].name()));
    end
    frame = next_frame();
    frame.num_entries = 40;
    frame.build_children();
    check(frame, PARSE_OK, "allData with a 0x81 length");
    frame = next_frame();
    frame.num_entries = 200;
    frame.build_children();
    check(frame, PARSE_OK, "goosePdu and allData with 0x82 lengths");

    // Indefinite and unsupported long forms on every child
    for (int c = 0; c < children; c++) begin
      frame = next_frame();
      frame.children[c].form = FORM_INDEFINITE;
      check(frame, REASON_UNSUPPORTED_LENGTH, $sformatf("indefinite length on child %0d", c));
      frame = next_frame();
      frame.children[c].form = (c % 2 == 0) ? FORM_83 : FORM_84;
      check(frame, REASON_UNSUPPORTED_LENGTH, $sformatf("0x83 or 0x84 length on child %0d", c));
      frame = next_frame();
      frame.children[c].form = FORM_RAW;
      frame.children[c].raw_length = raw_octets[c%4];
      check(frame, REASON_UNSUPPORTED_LENGTH, $sformatf(
            "length octet 0x%02h on child %0d", raw_octets[c%4], c));
    end
    frame = next_frame();
    frame.pdu_form = FORM_INDEFINITE;
    check(frame, REASON_UNSUPPORTED_LENGTH, "indefinite goosePdu length");
    frame = next_frame();
    frame.pdu_form = FORM_83;
    check(frame, REASON_UNSUPPORTED_LENGTH, "0x83 goosePdu length");
    frame = next_frame();
    frame.pdu_form = FORM_RAW;
    frame.pdu_raw_length = 8'hFF;
    check(frame, REASON_UNSUPPORTED_LENGTH, "goosePdu length octet 0xFF");
    note("unsupported forms rejected");

    // Header Length below 8, exactly 8, and too short for the goosePdu length
    for (int length = 0; length <= 10; length++) begin
      frame = next_frame();
      frame.header_length_value = length;
      check(frame, length == 8 ? REASON_MISSING_FIELD : REASON_BAD_LENGTH, $sformatf(
            "header Length %0d", length));
    end

    // Header Length and goosePdu end disagree
    foreach (raw_octets[k]) begin
      frame = next_frame();
      frame.header_length_delta = (k == 0) ? -1 : k * 3;
      frame.pad_to = 200;
      check(frame, REASON_BAD_LENGTH, $sformatf(
            "header Length off by %0d", frame.header_length_delta));
    end
    frame = next_frame();
    frame.header_length_delta = 60;
    frame.pad_to = 0;
    check(frame, REASON_BAD_LENGTH, "header Length beyond the frame");
    foreach (raw_octets[k]) begin
      frame = next_frame(k[0]);
      frame.pdu_length_delta = (k < 2) ? -1 - k : k - 1;
      check(frame, REASON_BAD_LENGTH, $sformatf("goosePdu length off by %0d", frame.pdu_length_delta
            ));
    end

    // Children that run past the goosePdu end
    frame = next_frame();
    frame.children[children-1].length_delta = 1;
    check(frame, REASON_BAD_LENGTH, "allData one octet too long");
    frame = next_frame();
    frame.children[0].form = FORM_RAW;
    frame.children[0].raw_length = 8'h7F;
    check(frame, REASON_BAD_LENGTH, "gocbRef length 127");
    frame = next_frame(1'b1);
    frame.children[1].form = FORM_82;
    frame.children[1].length_delta = 300;
    check(frame, REASON_BAD_LENGTH, "TAL with a 0x82 length past the end");
    quiesce();
    note($sformatf("%0d length cases checked", expectations_checked));
  endtask
endclass
