// Reset bounce in the synchronizer, five descriptors waiting at once

class hsr_corner_reset_bounce extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // Move registers off their reset values and count some frames
  task dirty_state(int round);
    bit [31:0] words[4*NUM_WAYS];
    env.configure(1'b0, 1'b1, 1'b0, 1'b1, 3'd5);
    env.host.write(REG_FORGET_TIME, 32'd1000);
    env.host.write(REG_IRQ_ENABLE, 32'hF);
    for (int i = 0; i < 4; i++) pair(node(90 + round), 16'(16'h0300 * round + i), 2 * i);
    void'(env.send(PORT_I, interlink(node(95))));
    settle($sformatf("round %0d: traffic before the reset decided", round));
    env.host.read_bucket(int'(dmp_hsr_bucket(node(90 + round), 16'(16'h0300 * round))), words);
  endtask

  // Queue frames on every tap across the reset
  task frames_across(int round);
    longint start = env.cycle() + 2;
    for (int p = 0; p < NUM_TAPS; p++) begin
      for (int i = 0; i < 6; i++) begin
        if (p == PORT_I) void'(env.send(p, interlink(node(100 + i), 40), start));
        else void'(env.send(p, hsr(node(100 + i), 16'(16'h0800 * round + i), 40), start + p));
      end
    end
    env.wait_cycles(14);
  endtask

  // Read a register and compare under a mask
  task expect_register(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] data;
    env.host.read(addr, data);
    hand_checks++;
    if ((data & mask) != expected)
      hand_fail($sformatf(
                "%s: 0x%08h at 0x%03h, expected 0x%08h under mask 0x%08h",
                what,
                data,
                addr,
                expected,
                mask
                ));
  endtask

  function int verdicts_between(longint first, longint last);
    int found = 0;
    for (int p = 0; p < NUM_RING; p++)
    foreach (heads_seen[p][cycle]) if (cycle >= first && cycle <= last) found++;
    for (int p = 0; p < NUM_TAPS; p++)
    foreach (ends_seen[p][cycle]) if (cycle >= first && cycle <= last) found++;
    return found;
  endfunction

  // Bounce rst_n high for high_cycles inside the reset, then release it
  task bounce(int round, int high_cycles);
    longint drop;
    longint bounce_rise;
    longint release_cycle;
    longint access_expected;
    longint ready_seen = -1;
    bit [31:0] data;
    bit read_done;
    int quiet_before = env.monitor.reset_cycles_checked;
    int quiet_expected;
    string what = $sformatf("round %0d, rst_n high for %0d cycles", round, high_cycles);

    dirty_state(round);
    frames_across(round);

    // Drop rst_n with frames on every tap
    drop = env.cycle();
    env.vif.rst_n = 1'b0;
    env.wait_cycles(3);

    // Start a counter read in reset and bounce rst_n under it
    read_done = 1'b0;
    fork
      begin
        env.host.read(REG_COUNTERS + 12'(4 * int'(CNT_TX_C)), data);
        read_done = 1'b1;
      end
    join_none
    env.wait_cycles(2);
    bounce_rise   = env.cycle();
    env.vif.rst_n = 1'b1;
    env.wait_cycles(high_cycles);
    env.vif.rst_n = 1'b0;
    progress($sformatf(
             "%s: rst_n rose in cycle %0d and fell in cycle %0d", what, bounce_rise, env.cycle()));
    env.wait_cycles(4);
    release_cycle = env.cycle();
    env.vif.rst_n = 1'b1;
    progress($sformatf("%s: reset released in cycle %0d", what, release_cycle));

    // Check the held read completes in the first cycle out of reset
    access_expected = high_cycles > 2 ? bounce_rise + 2 : release_cycle + 2;
    while (!read_done && env.cycle() < release_cycle + 40) env.wait_cycles(1);
    hand_checks++;
    if (!read_done) hand_fail($sformatf("%s: the read held over the reset never completed", what));
    else if (env.host.last_access != access_expected)
      hand_fail($sformatf(
                "%s: the read held over the reset completed in cycle %0d, expected %0d",
                what,
                env.host.last_access,
                access_expected
                ));
    hand_checks++;
    if (read_done && data != 32'h0)
      hand_fail($sformatf("%s: CntTxC read %0d after the reset, expected 0", what, data));

    // Check the counters before ready
    expect_register(REG_STATUS, 32'h7, 32'h0, {what, ", STATUS before ready"});
    for (int c = 0; c < NUM_COUNTERS; c++)
      expect_register(REG_COUNTERS + 12'(4 * c), 32'hFFFF_FFFF, 32'h0, $sformatf(
                      "%s, counter %0d before ready", what, c));

    // Watch for the rise of ready
    while (env.cycle() < release_cycle + 1100) begin
      @(negedge env.vif.clk);
      #1;
      if (ready_seen < 0 && env.vif.ready === 1'b1) ready_seen = env.vif.cycle;
    end
    hand_checks++;
    if (ready_seen != release_cycle + 1026)
      hand_fail($sformatf(
                "%s: ready rose in cycle %0d, expected %0d", what, ready_seen, release_cycle + 1026
                ));

    // Check no verdict came for the cut or early frames
    hand_checks++;
    if (verdicts_between(drop, release_cycle + 1026) != 0)
      hand_fail($sformatf(
                "%s: %0d verdicts between the reset and the rise of ready",
                what,
                verdicts_between(
                    drop, release_cycle + 1026
                )
                ));

    // Count the quiet cycles: five low, the bounce, four low, two in the synchronizer
    quiet_expected = 11 + (high_cycles > 2 ? 2 : high_cycles);
    hand_checks++;
    if (env.monitor.reset_cycles_checked - quiet_before != quiet_expected)
      hand_fail($sformatf(
                "%s: %0d cycles checked as in reset, expected %0d",
                what,
                env.monitor.reset_cycles_checked - quiet_before,
                quiet_expected
                ));

    // Check the reset values
    expect_register(REG_ID, 32'hFFFF_FFFF, 32'h4853_0100, {what, ", ID"});
    expect_register(REG_CTRL, 32'hFFFF_FFFF, 32'h0000_0004, {what, ", CTRL"});
    expect_register(REG_OPTIONS, 32'hFFFF_FFFF, 32'h0, {what, ", OPTIONS"});
    expect_register(REG_STATUS, 32'h7, 32'h1, {what, ", STATUS"});
    expect_register(REG_FORGET_TIME, 32'hFFFF_FFFF, 32'd7813, {what, ", FORGET_TIME"});
    expect_register(REG_SEQ_COUNTER, 32'hFFFF_FFFF, 32'h0, {what, ", SEQ_COUNTER"});
    expect_register(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0, {what, ", IRQ_STATUS"});
    expect_register(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h0, {what, ", IRQ_ENABLE"});
    for (int w = 0; w < 4 * NUM_WAYS; w++)
      expect_register(REG_TABLE_DATA + 12'(4 * w), 32'hFFFF_FFFF, 32'h0, $sformatf(
                      "%s, TABLE_DATA word %0d", what, w));
    for (int c = 0; c < NUM_COUNTERS; c++)
      expect_register(REG_COUNTERS + 12'(4 * c), 32'hFFFF_FFFF, 32'h0, $sformatf(
                      "%s, counter %0d after ready", what, c));
    hand_checks++;
    if (env.vif.irq !== 1'b0) hand_fail({what, ": irq high after the reset"});

    // Send traffic after ready
    foreach (env.taps[p]) env.taps[p].flush(1'b0);
    env.wait_taps_idle();
    env.configure(1'b0);
    for (int i = 0; i < 4; i++) pair(node(110 + round), 16'(16'h0C00 + 16'h0100 * round + i), i);
    void'(env.send(PORT_I, interlink(node(115))));
    settle($sformatf("%s: traffic after the reset decided", what));
  endtask

  task body();
    bounce(0, 1);
    bounce(1, 2);
    bounce(2, 1);
    bounce(3, 3);
    env.check_table(16);
  endtask
endclass

// Head descriptors of A and B and end descriptors of A, B and I all pending together

class hsr_corner_five_pending extends dmp_hsr_corner_test;
  int five_waiting;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // Narrow the window to the cycles this descriptor waits in
  function void window(dmp_hsr_kind_e kind, longint beat, inout longint first, inout longint last);
    longint slot = slot_for(kind, beat);
    if (beat + 3 > first) first = beat + 3;
    if (slot - 1 < last) last = slot - 1;
  endfunction

  // Count the group when the five waits overlap
  function bit overlap(string what, dmp_hsr_tap_job head_a, dmp_hsr_tap_job head_b,
                       dmp_hsr_tap_job end_a, dmp_hsr_tap_job end_b, dmp_hsr_tap_job end_i);
    longint first = -1;
    longint last = longint'(1) << 60;
    window(KIND_A_HEAD, head_a.seq_cycle, first, last);
    window(KIND_B_HEAD, head_b.seq_cycle, first, last);
    window(KIND_A_END, end_a.tlast_cycle, first, last);
    window(KIND_B_END, end_b.tlast_cycle, first, last);
    window(KIND_I_END, end_i.tlast_cycle, first, last);
    if (first > last) begin
      progress($sformatf(
               "%s: beats in %0d %0d %0d %0d %0d, the first wait ends in %0d",
               what,
               head_a.seq_cycle,
               head_b.seq_cycle,
               end_a.tlast_cycle,
               end_b.tlast_cycle,
               end_i.tlast_cycle,
               last
               ));
      return 1'b0;
    end
    five_waiting++;
    progress($sformatf("%s: five descriptors waiting in cycles %0d to %0d", what, first, last));
    return 1'b1;
  endfunction

  // Build a runt of 18 octets with a good tag, which ends on its SeqNr beat
  function dmp_hsr_model_octets_t seq_runt(bit [47:0] source, bit [15:0] seq, bit [3:0] path);
    dmp_hsr_frame result = frame(ENCAP_HSR, source, seq, 20);
    result.path = path;
    result.lsdu_error = -2;
    result.truncate_to = 18;
    return result.octets();
  endfunction

  function dmp_hsr_model_octets_t runt(bit [47:0] source, bit [15:0] seq, int length,
                                       bit [3:0] path);
    return length == 18 ? seq_runt(source, seq, path) : hsr(source, seq, length, path);
  endfunction

  // Send runts on A and B with a frame from I ending beside them
  task runts(bit [15:0] seq, int phase, int length, int skew, bit mac_error);
    longint beat = beat_for_slot(KIND_A_HEAD, env.cycle() + 60) + phase;
    dmp_hsr_tap_job copy_a;
    dmp_hsr_tap_job copy_b;
    dmp_hsr_tap_job from_i;
    string what = $sformatf(
        "runts of %0d octets, phase %0d, B and I %0d later%s",
        length,
        phase,
        skew,
        mac_error ? ", MAC error on A" : ""
    );
    copy_a = env.send_seq_at(PORT_A, runt(node(120), seq, length, 4'h0), beat, mac_error);
    copy_b = env.send_seq_at(PORT_B, runt(node(120), seq, length, 4'h1), beat + skew);
    from_i = env.send_tlast_at(PORT_I, interlink(node(121), 40), beat + skew);
    env.wait_verdicts();
    if (!overlap(what, copy_a, copy_b, copy_a, copy_b, from_i) && length == 18 && skew == 0)
      error({what, ": the five descriptors did not wait together"});
  endtask

  // Send full frames back to back, the first end still waiting when the next head comes
  task back_to_back(bit [15:0] seq, int interlink_offset, bit mac_error_a, bit mac_error_b);
    longint slot = env.slot_of(KIND_A_END, env.cycle() + 120);
    dmp_hsr_tap_job first_a;
    dmp_hsr_tap_job next_a;
    dmp_hsr_tap_job first_b;
    dmp_hsr_tap_job next_b;
    dmp_hsr_tap_job from_i;
    string what = $sformatf(
        "back-to-back frames, I ending %0d cycles before the A end slot%s%s",
        -interlink_offset,
        mac_error_a ? ", MAC error on A" : "",
        mac_error_b ? ", MAC error on B" : ""
    );

    // The A end slot is S, so A ends in S - 15 and B in S - 13, both waiting 11 cycles
    first_a = env.send_tlast_at(PORT_A, hsr(node(122), seq, 64, 4'h0), slot - 15, mac_error_a);
    next_a  = env.send_seq_at(PORT_A, hsr(node(123), seq, 64, 4'h0), slot - 6);
    first_b = env.send_tlast_at(PORT_B, hsr(node(122), seq, 64, 4'h1), slot - 13);
    next_b  = env.send_seq_at(PORT_B, hsr(node(123), seq, 64, 4'h1), slot - 4, mac_error_b);
    from_i  = env.send_tlast_at(PORT_I, interlink(node(124), 64), slot + interlink_offset);
    env.wait_verdicts();
    if (!overlap(
            what, next_a, next_b, first_a, first_b, from_i
        ) && interlink_offset >= -11 && interlink_offset <= -4)
      error({what, ": the five descriptors did not wait together"});
  endtask

  task body();
    bit [15:0] seq = 16'h5100;
    int runt_groups = 0;
    int lengths[3] = '{18, 20, 24};

    env.configure(1'b0, 1'b1);

    // Sweep the runts over the period
    foreach (lengths[i]) begin
      int length = lengths[i];
      for (int phase = 0; phase < SLOT_PERIOD; phase++) begin
        for (int skew = 0; skew < 2; skew++) begin
          runts(seq++, phase, length, skew, phase == 5 && skew == 0);
          runt_groups++;
        end
      end
    end
    settle($sformatf("%0d runt groups, %0d with five descriptors waiting", runt_groups, five_waiting
           ));

    // Move the frame from I across the period
    for (int offset = -14; offset <= 0; offset++)
      back_to_back(seq++, offset, offset == -9, offset == -6);
    settle($sformatf(
           "back-to-back groups done, %0d groups with five descriptors waiting", five_waiting));
    env.check_table(32);
  endtask
endclass
