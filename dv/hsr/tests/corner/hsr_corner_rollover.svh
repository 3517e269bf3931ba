// Sequence counter roll-over

class hsr_corner_rollover extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    dmp_hsr_tap_job jobs[$];
    dmp_hsr_tap_job job;
    corner_end_seen_t seen;
    dmp_hsr_ring_node ring;
    dmp_hsr_prp_node lan_node;
    dmp_hsr_copy copies[$];
    bit [15:0] expected;
    bit [31:0] value;

    // HSR: frames from I take FFFD to 0001, and their ring copies are removed
    env.host.write(REG_SEQ_COUNTER, 32'hFFFD);
    env.configure(1'b0, 1'b1);
    env.host.write(REG_SEQ_COUNTER, 32'h0000, 1);
    for (int i = 0; i < 5; i++) jobs.push_back(env.send(PORT_I, interlink(node(60), 64)));
    env.wait_verdicts();
    expected = 16'hFFFD;
    foreach (jobs[i]) begin
      hand_checks++;
      if (!end_of(PORT_I, jobs[i], seen)) hand_fail($sformatf("frame %0d from I: no verdict", i));
      else if (seen.seq != expected || seen.edit != EDIT_ADD || seen.dest != 3'b011 ||
               seen.lsdu_size != 12'd56)
        hand_fail($sformatf(
                  "frame %0d from I: seq %04h edit %0d dest %03b lsdu %0d, expected seq %04h",
                  i,
                  seen.seq,
                  seen.edit,
                  seen.dest,
                  seen.lsdu_size,
                  expected
                  ));
      job = env.send(PORT_A, hsr(node(60), expected, 70, 4'h1), env.cycle() + 2);
      env.wait_verdicts();
      expect_head($sformatf("own %04h back on A", expected), PORT_A, job, 1'b0, REASON_OWN);
      expect_end($sformatf("own %04h back on A", expected), PORT_A, job, 3'b000, REASON_OWN);
      job = env.send(PORT_B, hsr(node(60), expected, 70, 4'h0), env.cycle() + 2);
      env.wait_verdicts();
      expect_end($sformatf("own %04h back on B", expected), PORT_B, job, 3'b000, REASON_OWN);
      expected++;
    end
    expect_counter(CNT_OWN_RX_A, 5);
    expect_counter(CNT_OWN_RX_B, 5);
    progress("HSR sequence counter rolled over from FFFD, own frames removed");

    // Ring node SeqNrs across the roll-over
    ring = new("ring", node(61));
    ring.next_seq = 16'hFFFA;
    ring.skew_min = -200;
    ring.skew_max = 200;
    for (int i = 0; i < 12; i++) ring.emit(env.cycle() + 300 + i * 100, copies);
    plan.reset_ports(env.cycle() + 10);
    plan.place_all(copies);
    foreach (copies[i]) void'(send_copy(copies[i]));
    env.wait_verdicts();
    progress(ring.summary());

    // PRP: FFFF to 0001
    env.write_ctrl(1'b0, 1'b0);
    env.wait_cycles(30);
    env.host.write(REG_SEQ_COUNTER, 32'hFFFF);
    env.host.read(REG_SEQ_COUNTER, value);
    env.configure(1'b1, 1'b1);
    jobs.delete();
    for (int i = 0; i < 3; i++) jobs.push_back(env.send(PORT_I, interlink(node(62), 80)));
    env.wait_verdicts();
    expected = 16'hFFFF;
    foreach (jobs[i]) begin
      hand_checks++;
      if (!end_of(PORT_I, jobs[i], seen))
        hand_fail($sformatf("PRP frame %0d from I: no verdict", i));
      else if (seen.seq != expected || seen.edit != EDIT_ADD || seen.lsdu_size != 12'd72)
        hand_fail($sformatf(
                  "PRP frame %0d from I: seq %04h edit %0d lsdu %0d, expected seq %04h",
                  i,
                  seen.seq,
                  seen.edit,
                  seen.lsdu_size,
                  expected
                  ));
      expected++;
    end
    lan_node = new("lan", node(63));
    lan_node.next_seq = 16'hFFFD;
    lan_node.skew_min = -300;
    lan_node.skew_max = 300;
    copies.delete();
    for (int i = 0; i < 8; i++) lan_node.emit(env.cycle() + 300 + i * 150, copies);
    plan.reset_ports(env.cycle() + 10);
    plan.place_all(copies);
    foreach (copies[i]) void'(send_copy(copies[i]));
    env.wait_verdicts();
    progress(lan_node.summary());
    progress("PRP sequence counter rolled over from FFFF");
    env.check_table(16);
  endtask
endclass
