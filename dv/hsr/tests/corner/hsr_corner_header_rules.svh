// Header fields of short, long and link-local frames

class hsr_corner_header_rules extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  function dmp_hsr_model_octets_t first_octets(dmp_hsr_model_octets_t octets, int count);
    dmp_hsr_model_octets_t result = octets;
    while (result.size() > count) void'(result.pop_back());
    return result;
  endfunction

  function dmp_hsr_model_octets_t tagged_to(bit [47:0] destination, bit [47:0] source,
                                            bit [15:0] seq, bit [3:0] path);
    dmp_hsr_frame result = frame(ENCAP_HSR, source, seq, 64);
    result.destination = destination;
    result.path = path;
    return result.octets();
  endfunction

  // Check the SeqNr, edit and LSDU size of an end verdict of I
  function void expect_added(string what, dmp_hsr_tap_job job, bit [11:0] lsdu_size);
    corner_end_seen_t seen;
    hand_checks++;
    if (!end_of(PORT_I, job, seen)) hand_fail($sformatf("%s: no end verdict", what));
    else if (seen.dest != 3'b011 || seen.edit != EDIT_ADD || seen.lsdu_size != lsdu_size)
      hand_fail($sformatf(
                "%s: dest %03b edit %0d lsdu %0d, expected dest 011 edit 2 lsdu %0d",
                what,
                seen.dest,
                seen.edit,
                seen.lsdu_size,
                lsdu_size
                ));
  endfunction

  // A DA is link-local only when all six octets arrived, and short I frames wrap the size
  task partial_destination();
    dmp_hsr_model_octets_t link_local = plain(node(120), 64, 48'h0180_C200_000E);
    dmp_hsr_tap_job ring_cut;
    dmp_hsr_tap_job host_cut;
    dmp_hsr_tap_job host_one;
    dmp_hsr_tap_job host_whole;
    ring_cut   = env.send(PORT_A, first_octets(link_local, 5), env.cycle() + 2);
    host_cut   = env.send(PORT_I, first_octets(link_local, 4), env.cycle() + 2);
    host_one   = env.send(PORT_I, first_octets(link_local, 1), env.cycle() + 2);
    host_whole = env.send(PORT_I, first_octets(link_local, 6), env.cycle() + 2);
    env.wait_verdicts();
    expect_end("ring frame cut inside a link-local DA", PORT_A, ring_cut, 3'b000, REASON_UNTAGGED);
    expect_end("I frame cut inside a link-local DA", PORT_I, host_cut, 3'b011, REASON_ACCEPT);
    expect_added("I frame of 4 octets", host_cut, 12'(4 + 6 - 14));
    expect_added("I frame of 1 octet", host_one, 12'(1 + 6 - 14));
    expect_end("I frame of a whole link-local DA", PORT_I, host_whole, 3'b011, REASON_LINK_LOCAL);
    progress("link-local only with six DA octets, I sizes taken modulo 4,096");
  endtask

  // Tag rules apply whatever the DA
  task tagged_link_local();
    bit [47:0] link_local = 48'h0180_C200_000E;
    bit [47:0] source = node(121);
    dmp_hsr_tap_job copy_a;
    dmp_hsr_tap_job copy_b;
    dmp_hsr_tap_job host_frame;
    bit [31:0] errors_c;
    read_counter(CNT_ERRORS_C, errors_c);
    copy_a = env.send(PORT_A, tagged_to(link_local, source, 16'h3300, 4'h1), env.cycle() + 2);
    copy_b = env.send(PORT_B, tagged_to(link_local, source, 16'h3300, 4'h0), env.cycle() + 60);
    host_frame =
        env.send(PORT_I, tagged_to(link_local, node(122), 16'h3301, 4'h0), env.cycle() + 2);
    env.wait_verdicts();
    expect_head("HSR-tagged link-local frame on A", PORT_A, copy_a, 1'b1, REASON_ACCEPT);
    expect_end("HSR-tagged link-local frame on A", PORT_A, copy_a, 3'b100, REASON_ACCEPT);
    expect_head("HSR-tagged link-local frame on B", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_end("HSR-tagged link-local frame on B", PORT_B, copy_b, 3'b000, REASON_DUPLICATE);
    expect_end("HSR-tagged link-local frame from I", PORT_I, host_frame, 3'b000, REASON_TAGGED_IN);
    expect_counter(CNT_ERRORS_C, errors_c + 1);
    progress("HSR-tagged link-local frames follow the tag rules");
  endtask

  // The length saturates at 4,095 octets
  task long_frames();
    bit [47:0] source = node(123);
    dmp_hsr_frame fitted = frame(ENCAP_HSR, source, 16'h3400, 4200);
    dmp_hsr_frame wrapped = frame(ENCAP_HSR, source, 16'h3401, 4200);
    dmp_hsr_tap_job good;
    dmp_hsr_tap_job bad;
    dmp_hsr_tap_job host_frame;

    // LSDU size of the saturated length, and the true size modulo 4,096
    fitted.path = 4'h1;
    fitted.lsdu_error = MAX_LENGTH - 4200;
    wrapped.path = 4'h1;
    good = env.send(PORT_A, fitted.octets(), env.cycle() + 2);
    bad = env.send(PORT_A, wrapped.octets(), env.cycle() + 2);
    host_frame = env.send(PORT_I, interlink(node(124), 4200), env.cycle() + 2);
    env.wait_verdicts();
    expect_end("4,200-octet frame sized for 4,095", PORT_A, good, 3'b100, REASON_ACCEPT);
    expect_end("4,200-octet frame with its true size", PORT_A, bad, 3'b000, REASON_BAD_TAG);
    expect_added("4,200-octet frame from I", host_frame, 12'(MAX_LENGTH + 6 - 14));
    progress("frame length saturates at 4,095 octets");
  endtask

  // With the FCS on the tap, a runt whose SeqNr octets are its FCS still makes a head
  // descriptor, and its end token takes the head token's flags back
  task fcs_runts();
    int head_first = 0;
    int end_first = 0;
    env.configure(1'b0, 1'b1, 1'b1);
    for (int phase = 0; phase < SLOT_PERIOD; phase++) begin
      bit [47:0] source = node(130 + phase);
      dmp_hsr_model_octets_t octets = first_octets(hsr(source, 16'h3500, 64, 4'h1), 14);
      bit [31:0] crc = dmp_hsr_frame::crc32(octets);
      bit [15:0] key_seq;
      dmp_hsr_tap_job runt;
      dmp_hsr_tap_job copy_b;
      string what = $sformatf("FCS runt at phase %0d", phase);
      for (int i = 0; i < 4; i++) octets.push_back(crc[8*i+:8]);
      key_seq = {octets[16], octets[17]};
      runt = env.send_seq_at(PORT_A, octets, beat_for_slot(KIND_A_HEAD, env.cycle() + 40) + phase);
      env.wait_verdicts();
      copy_b = env.send(PORT_B, hsr(source, key_seq, 64, 4'h0), env.cycle() + 2);
      env.wait_verdicts();
      if (end_token_first(PORT_A, runt)) begin
        end_first++;
        expect_head(what, PORT_A, runt, 1'b0, REASON_FRAME_ENDED);
      end else begin
        head_first++;
        expect_head(what, PORT_A, runt, 1'b1, REASON_ACCEPT);
      end
      expect_end(what, PORT_A, runt, 3'b000, REASON_BAD_TAG);
      expect_head({what, ", B copy of its key"}, PORT_B, copy_b, 1'b1, REASON_ACCEPT);
      expect_end({what, ", B copy of its key"}, PORT_B, copy_b, 3'b100, REASON_ACCEPT);
      env.read_bucket(int'(dmp_hsr_bucket(source, key_seq)));
    end
    hand_checks++;
    if (head_first == 0 || end_first == 0) hand_fail("FCS runts did not reach both token orders");
    progress($sformatf(
             "FCS runts: %0d with the head token first, %0d with the end token first",
             head_first,
             end_first
             ));
  endtask

  task body();
    env.configure(1'b0, 1'b1);
    partial_destination();
    tagged_link_local();
    long_frames();
    fcs = 1'b1;
    fcs_runts();
    fcs = 1'b0;
    env.require_cover('{"take-back leaves the entry free"});
    env.read_counters();
    env.check_table(16);
  endtask
endclass
