// Descriptors that break the tap rule

class hsr_top_tap_rule extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Three frames back to back: the second ends 11 cycles after the first, and the
  // third completes its SeqNr 11 cycles after the second
  task burst(int port, bit [15:0] seq);
    longint start = env.cycle() + 20;
    int lengths[3] = '{24, 22, 26};
    for (int i = 0; i < 3; i++) begin
      dmp_hsr_tap_job job;
      if (port == PORT_I) job = env.send_at(port, plain(node(80), lengths[i]), start);
      else job = env.send_at(port, hsr(node(80 + port), seq + 16'(i), lengths[i]), start);
      job.break_tap_rule = 1'b1;
      start += lengths[i] / 2;
    end
    env.wait_verdicts();
  endtask

  // Frames that end on their SeqNr beat, back to back, so the second breaks both rules
  // and counts two overruns, and the third is measured from the first
  task seq_beat_burst(int port, bit [15:0] seq);
    longint start = env.cycle() + 20;
    for (int i = 0; i < 3; i++) begin
      dmp_hsr_frame   short_frame = frame(ENCAP_HSR, node(83 + port), seq + 16'(i), 18);
      dmp_hsr_tap_job job;

      // Cut to the end of the SeqNr, with the size of the cut frame
      short_frame.path = {3'd0, port == PORT_A};
      short_frame.lsdu_error = 18 - 14 - short_frame.lsdu_size();
      short_frame.truncate_to = 18;
      job = env.send_at(port, short_frame.octets(), start);
      job.break_tap_rule = 1'b1;
      start += 9;
    end
    env.wait_verdicts();
  endtask

  task body();
    bit [31:0] data;

    env.reset(8);
    env.wait_ready();
    env.configure(1'b0);
    env.host.write(REG_IRQ_ENABLE, 32'h2);

    // Each port alone, then all three at once
    burst(PORT_A, 16'h0010);
    burst(PORT_B, 16'h0020);
    burst(PORT_I, 16'h0000);
    progress("bursts on each port");
    env.read_counters();
    env.host.read(REG_IRQ_STATUS, data);
    env.host.write(REG_IRQ_STATUS, 32'h2);
    env.host.read(REG_IRQ_STATUS, data);

    fork
      burst(PORT_A, 16'h0030);
      burst(PORT_B, 16'h0030);
      burst(PORT_I, 16'h0000);
    join
    progress("bursts on all ports at once");
    env.read_counters();
    env.host.read(REG_IRQ_STATUS, data);

    seq_beat_burst(PORT_A, 16'h0040);
    seq_beat_burst(PORT_B, 16'h0050);
    env.read_counters();
    progress("frames that lose both descriptors on their SeqNr beat");
    env.require_cover('{"overrun head", "overrun end", "both descriptors of one beat lost",
                      "end token forwards after a lost head"});
  endtask
endclass
