// Field values, tags, EtherTypes and the exact-match key

class corner_traffic_fields extends dmp_corner_test;
  bit [31:0] action_0;
  bit [31:0] action_1;
  bit [1:0] action_at[longint];
  key_t subscribed[$];
  int port;
  int actions_checked;

  function new(dmp_env env, string name);
    super.new(env, name);
    action_0 = ACTION_0_RESET;
    action_1 = ACTION_1_RESET;
  endfunction

  // Action that the specification gives a reason under the written ACTION registers
  function bit [1:0] spec_action(int reason);
    bit [1:0] action = (reason < 16) ? action_0[2*reason+:2] : action_1[2*(reason-16)+:2];
    return (action == 2'd3) ? 2'd1 : action;
  endfunction

  task write_actions(bit [31:0] value_0, bit [31:0] value_1);
    action_0 = value_0;
    action_1 = value_1;
    write_register(REG_ACTION_0, value_0);
    write_register(REG_ACTION_1, value_1);
  endtask

  // Record the action of every verdict by cycle and port
  task action_monitor();
    forever begin
      @(negedge vif.clk);
      #1;
      for (int p = 0; p < NUM_PORTS; p++)
      if (vif.verdict_valid[p] === 1'b1) action_at[vif.cycle*NUM_PORTS+p] = vif.verdict_action[p];
    end
  endtask

  // Send one frame, then check its reason and its action at the port
  task check(ied_octets_t octets, int expected, string text, bit ber_clean = 1'b1);
    int p = port++ % NUM_PORTS;
    longint index;
    expect_verdict(p, octets, expected, text, 1'b0, ber_clean);
    index = (last_job.tlast_cycle + VERDICT_LATENCY) * NUM_PORTS + p;
    actions_checked++;
    if (!action_at.exists(index)) error($sformatf("%s: no action seen", text));
    else if (action_at[index] != spec_action(expected))
      error($sformatf(
            "%s: action %0d, expected %0d for %s",
            text,
            action_at[index],
            spec_action(
                expected
            ),
            reason_name(
                expected
            )
            ));
  endtask

  task check_frame(dmp_ied_frame frame, int expected, string text);
    check(frame.serialize(), expected, text, frame.ber_clean());
  endtask

  task add(dmp_ied_frame stream, int sub, bit [31:0] conf_rev, bit sim_mode = 1'b0);
    subscribe(stream, sub, conf_rev, sim_mode);
    subscribed.push_back(key_of(stream));
  endtask

  // Frame of a stream with chosen integer widths
  function dmp_ied_frame widths(dmp_ied_frame stream, bit [31:0] st_num, int st_width,
                                bit [31:0] sq_num, int sq_width, bit [31:0] conf_rev,
                                int conf_width, bit [31:0] tal, int tal_width);
    dmp_ied_frame frame = counters(stream, st_num, sq_num, tal);
    frame.conf_rev = conf_rev;
    frame.integer_width[TAG_ST_NUM] = st_width;
    frame.integer_width[TAG_SQ_NUM] = sq_width;
    frame.integer_width[TAG_CONF_REV] = conf_width;
    frame.integer_width[TAG_TAL] = tal_width;
    return frame;
  endfunction

  // Compare the block's state with values worked out by hand
  task expect_state(int sub, bit [31:0] st_num, bit [31:0] sq_num, bit [45:0] deadline,
                    string text);
    bit [31:0] st_read;
    bit [31:0] sq_read;
    bit [ 2:0] flags;
    bit [45:0] deadline_read;
    read_state(sub, st_read, sq_read, flags, deadline_read);
    if (st_read != st_num || sq_read != sq_num || flags != 3'b011 || deadline_read != deadline)
      error($sformatf(
            "%s: stNum 0x%08h sqNum 0x%08h flags %03b deadline 0x%012h, expected 0x%08h 0x%08h 011 0x%012h",
            text,
            st_read,
            sq_read,
            flags,
            deadline_read,
            st_num,
            sq_num,
            deadline
            ));
  endtask

  // Integers read as unsigned at every width, with and without leading zeros
  task integers();
    dmp_ied_frame narrow = make_stream(40);
    dmp_ied_frame high = make_stream(41, 1'b1);
    dmp_ied_frame frame;
    longint unsigned timestamp;

    add(narrow, 600, 32'd128);
    add(high, 601, 32'hFFFF_FFFF);

    // One-octet values with the top bit set
    frame = widths(narrow, 32'd144, 1, 32'd255, 1, 32'd128, 1, 32'd255, 1);
    check_frame(frame, REASON_INITIAL,
                "stNum 0x90, sqNum 0xFF, confRev 0x80, TAL 0xFF in one octet");
    timestamp = env.model.tod_at(last_job.tlast_cycle);
    expect_state(600, 32'd144, 32'd255, deadline_of(timestamp, 32'd255), "one-octet integers");

    frame = widths(narrow, 32'd144, 2, 32'd256, 4, 32'd128, 4, 32'h8000, 2);
    check_frame(frame, REASON_RETRANSMISSION,
                "leading zeros on stNum, sqNum and confRev, TAL 0x8000");
    timestamp = env.model.tod_at(last_job.tlast_cycle);
    expect_state(600, 32'd144, 32'd256, deadline_of(timestamp, 32'h8000), "two-octet TAL");

    frame = widths(narrow, 32'd145, 3, 32'd0, 1, 32'd128, 5, 32'hFF_FFFF, 3);
    check_frame(frame, REASON_NEW_EVENT, "stNum in three octets, confRev in five, TAL 0xFFFFFF");
    timestamp = env.model.tod_at(last_job.tlast_cycle);
    expect_state(600, 32'd145, 32'd0, deadline_of(timestamp, 32'hFF_FFFF), "three-octet TAL");

    frame = widths(narrow, 32'd146, 1, 32'd0, 1, 32'hFFFF_FF80, 4, 32'd100, 1);
    check_frame(frame, REASON_CONFREV, "confRev 0xFFFFFF80 against 0x80");
    frame = widths(narrow, 32'd145, 1, 32'd0, 1, 32'd128, 2, 32'd100, 1);
    check_frame(frame, REASON_DUPLICATE, "the confRev failure changed nothing");

    // Four-octet values with the top bit set, and five octets with a leading zero
    frame = widths(high, 32'hFFFF_FFF0, 4, 32'h8000_0000, 4, 32'hFFFF_FFFF, 4, 32'd3, 4);
    check_frame(frame, REASON_INITIAL, "stNum 0xFFFFFFF0 and sqNum 0x80000000 in four octets");
    frame = widths(high, 32'hFFFF_FFF1, 5, 32'd0, 1, 32'hFFFF_FFFF, 5, 32'd3, 5);
    check_frame(frame, REASON_NEW_EVENT, "stNum and confRev in five octets");
    frame = widths(high, 32'hFFFF_FFF1, 4, 32'h7FFF_FFFF, 4, 32'hFFFF_FFFF, 4, 32'd3, 1);
    check_frame(frame, REASON_RETRANSMISSION, "sqNum 0x7FFFFFFF after 0");
    frame = widths(high, 32'hFFFF_FFF1, 4, 32'h8000_0001, 4, 32'hFFFF_FFFF, 4, 32'd3, 1);
    check_frame(frame, REASON_RETRANSMISSION, "sqNum 0x80000001 in four octets");
    frame = widths(high, 32'hFFFF_FFF1, 5, 32'h8000_0001, 5, 32'hFFFF_FFFF, 5, 32'd3, 2);
    check_frame(frame, REASON_DUPLICATE, "the same counters in five octets");
    frame = widths(high, 32'hFFFF_FFF1, 4, 32'h8000_0000, 4, 32'hFFFF_FFFF, 4, 32'd3, 1);
    check_frame(frame, REASON_STALE, "sqNum one behind");
    frame = widths(high, 32'hFFFF_FFF3, 4, 32'd1, 1, 32'hFFFF_FFFF, 4, 32'd3, 1);
    check_frame(frame, REASON_MISSED, "stNum two ahead in four octets");
    timestamp = env.model.tod_at(last_job.tlast_cycle);
    frame = widths(high, 32'hFFFF_FFF2, 4, 32'd9, 1, 32'hFFFF_FFFF, 4, 32'd3, 1);
    check_frame(frame, REASON_STALE, "stNum one behind");
    frame = widths(high, 32'hFFFF_FFF3, 4, 32'd1, 1, 32'h7FFF_FFFF, 4, 32'd3, 1);
    check_frame(frame, REASON_CONFREV, "confRev 0x7FFFFFFF against 0xFFFFFFFF");
    expect_state(601, 32'hFFFF_FFF3, 32'd1, deadline_of(timestamp, 32'd3), "four-octet counters");
    note("integer widths checked");
  endtask

  // Frame with a boolean child present and a raw content octet
  function dmp_ied_frame boolean_frame(dmp_ied_frame stream, bit [31:0] sq_num, byte unsigned tag,
                                       byte unsigned value);
    dmp_ied_frame frame = counters(stream, 32'd1, sq_num, 32'd5000);
    if (tag == TAG_SIMULATION) frame.has_simulation = 1'b1;
    else frame.has_ndscom = 1'b1;
    frame.build_children();
    frame.children[frame.find_child(tag)].content[0] = value;
    return frame;
  endfunction

  // Any non-zero boolean octet is true
  task booleans();
    dmp_ied_frame live = make_stream(42);
    dmp_ied_frame test_mode = make_stream(43, 1'b1);
    byte unsigned values[4] = '{8'h01, 8'h02, 8'h80, 8'hFE};
    int sq_num = 1;

    add(live, 602, 32'd1);
    add(test_mode, 603, 32'd1, 1'b1);
    check_frame(counters(live, 32'd1, sq_num, 32'd5000), REASON_INITIAL, "live stream");
    foreach (values[i]) begin
      check_frame(boolean_frame(live, sq_num + 1, TAG_SIMULATION, values[i]), REASON_SIMULATION,
                  $sformatf("simulation 0x%02h on a live subscription", values[i]));
      check_frame(boolean_frame(live, sq_num + 1, TAG_NDS_COM, values[i]), REASON_NDSCOM, $sformatf(
                  "ndsCom 0x%02h", values[i]));
    end
    sq_num++;
    check_frame(boolean_frame(live, sq_num, TAG_SIMULATION, 8'h00), REASON_RETRANSMISSION,
                "simulation 0x00 after the failed checks");
    sq_num++;
    check_frame(boolean_frame(live, sq_num, TAG_NDS_COM, 8'h00), REASON_RETRANSMISSION,
                "ndsCom 0x00");

    check_frame(boolean_frame(test_mode, 1, TAG_SIMULATION, 8'h01), REASON_INITIAL,
                "simulation 0x01 on a simulation subscription");
    check_frame(boolean_frame(test_mode, 2, TAG_SIMULATION, 8'h40), REASON_RETRANSMISSION,
                "simulation 0x40 on a simulation subscription");
    check_frame(boolean_frame(test_mode, 3, TAG_SIMULATION, 8'h00), REASON_SIMULATION,
                "simulation 0x00 on a simulation subscription");
    check_frame(counters(test_mode, 32'd1, 32'd3, 32'd5000), REASON_SIMULATION,
                "simulation absent on a simulation subscription");
    check_frame(boolean_frame(test_mode, 3, TAG_SIMULATION, 8'hFE), REASON_RETRANSMISSION,
                "simulation 0xFE on a simulation subscription");
    note("boolean values checked");
  endtask

  // Insert octets into a serialized frame
  static function ied_octets_t insert_octets(ied_octets_t octets, int position, ied_octets_t extra);
    ied_octets_t result;
    foreach (octets[i]) begin
      if (i == position) result = {result, extra};
      result.push_back(octets[i]);
    end
    return result;
  endfunction

  // Tag control bits, priority tags, stacked tags and other EtherTypes
  task tags();
    dmp_ied_frame tagged_stream = make_stream(44, 1'b1);
    dmp_ied_frame plain = make_stream(45);
    dmp_ied_frame top_vid = make_stream(46, 1'b1);
    dmp_ied_frame frame;
    ied_octets_t octets;
    bit [15:0] ether_types[6] = '{16'h88B9, 16'h88BA, 16'h88B7, 16'hB888, 16'h0800, 16'h88A8};
    int sq_plain = 1;

    top_vid.vid = 12'hFFF;
    add(tagged_stream, 604, 32'd1);
    add(plain, 605, 32'd1);
    add(top_vid, 606, 32'd1);

    // PCP and DEI are not part of the VID
    frame = counters(tagged_stream, 32'd1, 32'd1, 32'd5000);
    frame.vlan_priority = 3'd7;
    octets = frame.serialize();
    octets[14] |= 8'h10;
    check(octets, REASON_INITIAL, "PCP 7 and DEI set", frame.ber_clean());
    frame  = counters(tagged_stream, 32'd1, 32'd2, 32'd5000);
    octets = frame.serialize();
    octets[14] |= 8'h10;
    check(octets, REASON_RETRANSMISSION, "DEI set", frame.ber_clean());

    // A priority tag has VID 0, which is the key of an untagged frame
    frame = counters(plain, 32'd1, 32'(sq_plain++), 32'd5000);
    frame.vlan_tagged = 1'b1;
    frame.vlan_priority = 3'd5;
    check_frame(frame, REASON_INITIAL, "priority tag with VID 0");
    check_frame(counters(plain, 32'd1, 32'(sq_plain++), 32'd5000), REASON_RETRANSMISSION,
                "untagged frame of the same key");
    frame = counters(plain, 32'd1, 32'(sq_plain++), 32'd5000);
    frame.vlan_tagged = 1'b1;
    octets = frame.serialize();
    octets[14] |= 8'h10;
    check(octets, REASON_RETRANSMISSION, "VID 0 with DEI set", frame.ber_clean());

    // VID 0xFFF and its neighbors
    check_frame(counters(top_vid, 32'd1, 32'd1, 32'd5000), REASON_INITIAL, "VID 0xFFF");
    frame = counters(top_vid, 32'd1, 32'd2, 32'd5000);
    frame.vid = 12'h7FF;
    check_frame(frame, REASON_UNMATCHED, "VID 0x7FF against 0xFFF");
    frame = counters(top_vid, 32'd1, 32'd2, 32'd5000);
    frame.vid = 12'hFFE;
    check_frame(frame, REASON_UNMATCHED, "VID 0xFFE against 0xFFF");
    frame = counters(top_vid, 32'd1, 32'd2, 32'd5000);
    frame.vlan_tagged = 1'b0;
    check_frame(frame, REASON_UNMATCHED, "untagged frame of a VID 0xFFF key");

    // Only one tag is accepted
    frame  = counters(tagged_stream, 32'd1, 32'd3, 32'd5000);
    octets = insert_octets(frame.serialize(), 16, '{8'h81, 8'h00, 8'h00, 8'h2D});
    check(octets, REASON_NON_GOOSE, "two 0x8100 tags");
    octets = frame.serialize();
    octets[12] = 8'h88;
    octets[13] = 8'hA8;
    check(octets, REASON_NON_GOOSE, "0x88A8 in place of 0x8100");
    octets = insert_octets(octets, 16, '{8'h81, 8'h00, 8'h00, 8'h2D});
    check(octets, REASON_NON_GOOSE, "0x88A8 tag then a 0x8100 tag");

    // Other EtherTypes, untagged and tagged
    foreach (ether_types[i]) begin
      frame = counters(plain, 32'd1, 32'(sq_plain), 32'd5000);
      frame.ether_type = ether_types[i];
      check_frame(frame, REASON_NON_GOOSE, $sformatf("EtherType 0x%04h", ether_types[i]));
      frame = counters(tagged_stream, 32'd1, 32'd3, 32'd5000);
      frame.ether_type = ether_types[i];
      check_frame(frame, REASON_NON_GOOSE, $sformatf("tagged EtherType 0x%04h", ether_types[i]));
    end
    frame = counters(plain, 32'd1, 32'(sq_plain), 32'd5000);
    frame.vlan_tagged = 1'b1;
    frame.ether_type = 16'h88B9;
    check_frame(frame, REASON_NON_GOOSE, "priority tag with EtherType 0x88B9");

    // Reserved fields, the source address and octets after the APDU are ignored
    frame = counters(plain, 32'd1, 32'(sq_plain++), 32'd5000);
    frame.reserved1 = 16'hFFFF;
    frame.reserved2 = 16'h8001;
    check_frame(frame, REASON_RETRANSMISSION, "reserved fields 0xFFFF and 0x8001");
    frame = counters(plain, 32'd1, 32'(sq_plain++), 32'd5000);
    frame.source = 48'hFFFF_FFFF_FFFF;
    check_frame(frame, REASON_RETRANSMISSION, "another source address");
    frame = counters(plain, 32'd1, 32'(sq_plain++), 32'd5000);
    frame.pad_to = 0;
    octets = frame.serialize();
    octets = {octets, 8'h61, 8'h03, 8'h80, 8'h01, 8'h00, 8'h8C, 8'h80, 8'hAB, 8'h82, 8'hFF, 8'hFF};
    check(octets, REASON_RETRANSMISSION, "TLV-like octets after the APDU end", frame.ber_clean());
    frame = counters(plain, 32'd1, 32'(sq_plain++), 32'd5000);
    frame.pad_to = 300;
    frame.fcs_octets = 4;
    check_frame(frame, REASON_RETRANSMISSION, "240 octets of padding and an FCS");
    note("tags and EtherTypes checked");
  endtask

  function bit subscribed_key(key_t key);
    foreach (subscribed[i]) if (subscribed[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  // Every one of the 76 key bits takes part in the match
  task key_bits();
    dmp_ied_frame stream = make_stream(47, 1'b1);
    dmp_ied_frame frame;
    key_t key;
    int flips;

    stream.destination = 48'h010C_CD01_022F;
    stream.vid = 12'h5A5;
    stream.appid = 16'h2A2F;
    add(stream, 607, 32'd1);
    check_frame(counters(stream, 32'd1, 32'd1, 32'd5000), REASON_INITIAL, "key before the flips");
    for (int bit_index = 0; bit_index < 76; bit_index++) begin
      frame = counters(stream, 32'd1, 32'd2, 32'd5000);
      if (bit_index < 16) frame.appid ^= 16'(1) << bit_index;
      else if (bit_index < 28) frame.vid ^= 12'(1) << (bit_index - 16);
      else frame.destination ^= 48'(1) << (bit_index - 28);
      key = key_of(frame);
      if (key != (key_of(stream) ^ (key_t'(1) << bit_index)))
        error($sformatf("key bit %0d: the frame carries the wrong key", bit_index));
      if (subscribed_key(key)) continue;
      flips++;
      check_frame(frame, REASON_UNMATCHED, $sformatf("key bit %0d flipped", bit_index));
    end
    check_frame(counters(stream, 32'd1, 32'd2, 32'd5000), REASON_RETRANSMISSION,
                "key after the flips");
    if (flips != 76) error($sformatf("%0d of 76 key bits flipped", flips));
    note($sformatf("%0d single-bit key changes checked", flips));
  endtask

  // Programmed actions on matched, unmatched and rejected frames
  task actions();
    dmp_ied_frame plain = make_stream(45);
    dmp_ied_frame frame;
    ied_octets_t octets;
    bit [31:0] sq_num = 1000;
    bit [31:0] patterns[3][2] = '{
        '{32'hFFFF_FFFF, 32'h0000_000F},
        '{32'hAAAA_AAAA, 32'h0000_000A},
        '{32'h1B9C_E463, 32'h0000_000E}
    };

    foreach (patterns[k]) begin
      write_actions(patterns[k][0], patterns[k][1]);
      check_frame(counters(plain, 32'd1, sq_num, 32'd5000), REASON_RETRANSMISSION, $sformatf(
                  "retransmission under actions 0x%08h", action_0));
      check_frame(counters(plain, 32'd1, sq_num++, 32'd5000), REASON_DUPLICATE, $sformatf(
                  "duplicate under actions 0x%08h", action_0));
      frame = counters(plain, 32'd1, sq_num, 32'd5000);
      frame.appid ^= 16'h8000;
      check_frame(frame, REASON_UNMATCHED, $sformatf("unmatched under actions 0x%08h", action_0));
      frame = counters(plain, 32'd1, sq_num, 32'd5000);
      frame.ether_type = 16'h0806;
      check_frame(frame, REASON_NON_GOOSE, $sformatf("non-GOOSE under actions 0x%08h", action_0));
      octets = counters(plain, 32'd1, sq_num, 32'd5000).serialize();
      while (octets.size() > 30) void'(octets.pop_back());
      check(octets, REASON_TRUNCATED, $sformatf("truncated under actions 0x%08h", action_1), 1'b0);
      frame = counters(plain, 32'd1, sq_num, 32'd5000);
      frame.build_children();
      frame.children.insert(2, dmp_ied_frame::child(8'h8E, '{8'h00}));
      check_frame(frame, REASON_UNKNOWN_FIELD, $sformatf(
                  "unknown tag under actions 0x%08h", action_1));
    end

    // Back to the reset actions: unmatched and non-GOOSE forward, malformed drops
    write_actions(ACTION_0_RESET, ACTION_1_RESET);
    frame = counters(plain, 32'd1, sq_num, 32'd5000);
    frame.appid ^= 16'h0100;
    check_frame(frame, REASON_UNMATCHED, "unmatched under the reset actions");
    octets = counters(plain, 32'd1, sq_num, 32'd5000).serialize();
    while (octets.size() > 23) void'(octets.pop_back());
    check(octets, REASON_TRUNCATED, "truncated under the reset actions", 1'b0);
    note($sformatf("%0d actions checked", actions_checked));
  endtask

  task body();
    fork
      action_monitor();
    join_none
    reader_enabled = 1'b1;
    integers();
    booleans();
    tags();
    key_bits();
    actions();
    quiesce();
    note($sformatf("%0d frames checked", expectations_checked));
  endtask
endclass
