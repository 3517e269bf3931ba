// Runt frames whose end token is taken before the head token

class hsr_corner_runt extends dmp_hsr_corner_test;
  int end_first;
  int head_first;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // One runt on a port with the SeqNr beat at a chosen phase of the period
  task one_runt(int port, bit [15:0] seq, int length, int phase, bit mac_error);
    longint seq_beat = beat_for_slot(KIND_A_HEAD, env.cycle() + 40) + phase;
    dmp_hsr_tap_job job;
    longint head_slot;
    longint end_slot;
    bit [2:0] forward_dest = port == PORT_A ? 3'b010 : 3'b001;
    string what = $sformatf(
        "runt of %0d octets on %s, phase %0d%s",
        length,
        port == PORT_A ? "A" : "B",
        phase,
        mac_error ? " with a MAC error" : ""
    );
    job = env.send_seq_at(port, hsr(node(75), seq, length, {3'd0, port == PORT_A}), seq_beat,
                          mac_error);
    env.wait_verdicts();
    head_slot = slot_for(port == PORT_A ? KIND_A_HEAD : KIND_B_HEAD, job.seq_cycle);
    end_slot  = slot_for(port == PORT_A ? KIND_A_END : KIND_B_END, job.tlast_cycle);
    if (end_slot < head_slot) begin
      end_first++;
      expect_head(what, port, job, 1'b0, REASON_FRAME_ENDED);
      if (mac_error) expect_end(what, port, job, 3'b000, REASON_MAC_ERROR);
      else expect_end(what, port, job, 3'b100 | forward_dest, REASON_ACCEPT);
    end else begin
      head_first++;
      expect_head(what, port, job, 1'b1, REASON_ACCEPT);
      if (mac_error) expect_end(what, port, job, 3'b000, REASON_MAC_ERROR);
      else expect_end(what, port, job, 3'b100, REASON_ACCEPT);
    end
  endtask

  task body();
    int lengths[5] = '{18, 20, 26, 32, 40};
    bit [15:0] seq = 16'h0A00;
    dmp_hsr_tap_job copy_a;
    dmp_hsr_tap_job copy_b;
    corner_end_seen_t seen_a;
    corner_end_seen_t seen_b;
    corner_head_seen_t head_a;
    corner_head_seen_t head_b;
    int to_a;
    int to_b;

    env.configure(1'b0, 1'b1);

    // Single runts at every phase
    foreach (lengths[i]) begin
      for (int phase = 0; phase < SLOT_PERIOD; phase++) begin
        one_runt(PORT_A, seq++, lengths[i], phase, 1'b0);
        one_runt(PORT_B, seq++, lengths[i], phase, phase % 3 == 0);
      end
    end
    progress(
        $sformatf(
        "%0d runts with the end token first, %0d with the head token first", end_first, head_first
        ));
    if (end_first == 0) error("no runt had its end token first");

    // Both copies as runts, forwarded at most once each way and delivered once
    foreach (lengths[i]) begin
      for (int phase = 0; phase < SLOT_PERIOD; phase++) begin
        longint seq_beat = beat_for_slot(KIND_A_HEAD, env.cycle() + 40) + phase;
        copy_a = env.send_seq_at(PORT_A, hsr(node(76), seq, lengths[i], 4'h1), seq_beat);
        copy_b =
            env.send_seq_at(PORT_B, hsr(node(76), seq, lengths[i], 4'h0), seq_beat + phase % 3);
        env.wait_verdicts();
        void'(end_of(PORT_A, copy_a, seen_a));
        void'(end_of(PORT_B, copy_b, seen_b));
        void'(head_of(PORT_A, copy_a, head_a));
        void'(head_of(PORT_B, copy_b, head_b));
        to_b = int'(seen_a.dest.to_b) + int'(head_a.forward);
        to_a = int'(seen_b.dest.to_a) + int'(head_b.forward);
        hand_checks++;
        if (to_a != 1 || to_b != 1 || int'(seen_a.dest.to_i) + int'(seen_b.dest.to_i) != 1)
          hand_fail($sformatf(
                    "runt pair %04h: %0d copies to A, %0d to B, %0d to I",
                    seq,
                    to_a,
                    to_b,
                    int'(seen_a.dest.to_i) + int'(seen_b.dest.to_i)
                    ));
        seq++;
      end
    end
    progress("runt pairs forwarded once each way and delivered once");
    env.read_counters();
    env.check_table(16);
  endtask
endclass
