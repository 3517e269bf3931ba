// Receive tap driver

class dmp_hsr_tap_job;
  byte unsigned octets[$];
  longint start_cycle;
  int gaps_before[int];
  int gap_percent;
  bit mac_error;
  bit break_tap_rule;
  bit exact;

  // Cycles as driven
  longint first_cycle;
  longint seq_cycle;
  longint tlast_cycle;
  bit started;
  bit done;

  function new(dmp_hsr_model_octets_t octets);
    this.octets = octets;
    first_cycle = -1;
    seq_cycle   = -1;
    tlast_cycle = -1;
  endfunction

  function int beats();
    return (octets.size() + 1) / 2;
  endfunction

  // Beat that holds octet 17 + V, the end of an HSR SeqNr
  function int seq_beat();
    int vlan = (octets.size() >= 14 && octets[12] == 8'h81 && octets[13] == 8'h00) ? 4 : 0;
    return (17 + vlan) / 2;
  endfunction
endclass

class dmp_hsr_tap_driver;
  virtual dmp_hsr_tb_if vif;
  int port;
  dmp_hsr_tap_job jobs[$];
  dmp_hsr_tap_job current;
  int beat;
  int gap_left;
  int frames_sent;
  bit have_tlast;
  bit have_seq;
  longint last_tlast;
  longint last_seq;

  function new(virtual dmp_hsr_tb_if vif, int port);
    this.vif  = vif;
    this.port = port;
  endfunction

  // First cycle in which a job can start without breaking the tap rule. The sums are
  // kept in longint, because a package width is an int unsigned and would make the
  // whole compare unsigned.
  function longint earliest(dmp_hsr_tap_job job);
    longint spacing = longint'(TAP_SPACING);
    longint first = job.start_cycle;
    longint bound;
    if (job.break_tap_rule) return first;
    if (have_tlast) begin
      bound = last_tlast + spacing - longint'(job.beats()) + 1;
      if (first < bound) first = bound;
    end
    if (have_seq) begin
      bound = last_seq + spacing - longint'(job.seq_beat());
      if (first < bound) first = bound;
    end
    return first;
  endfunction

  // Random data on idle cycles, which the block must ignore
  function void idle();
    vif.tap_tvalid[port] = 1'b0;
    vif.tap_tlast[port]  = 1'($urandom);
    vif.tap_tuser[port]  = 1'($urandom);
    vif.tap_tkeep[port]  = 2'($urandom);
    vif.tap_tdata[port]  = 16'($urandom);
  endfunction

  function void queue_job(dmp_hsr_tap_job job);
    jobs.push_back(job);
  endfunction

  function bit busy();
    return current != null || jobs.size() != 0;
  endfunction

  // Drop queued frames, and the one on the wire when cut is set
  function void flush(bit cut);
    jobs.delete();
    if (cut) current = null;
  endfunction

  // Drive one cycle, called at every falling edge
  function void drive();
    bit last;
    if (current == null && jobs.size() != 0 && earliest(jobs[0]) <= vif.cycle) begin
      current = jobs.pop_front();
      current.started = 1'b1;
      if (current.exact && vif.cycle != current.start_cycle)
        dmp_hsr_report::error(vif.cycle, $sformatf(
                              "frame on tap %0d meant for cycle %0d starts %s",
                              port,
                              current.start_cycle,
                              vif.cycle < current.start_cycle ? "early" : "late"
                              ));
      beat = 0;
      gap_left = current.gaps_before.exists(0) ? current.gaps_before[0] : 0;
    end
    if (current == null) begin
      idle();
      return;
    end
    if (gap_left > 0) begin
      gap_left--;
      idle();
      return;
    end

    // Present one beat
    if (beat == 0) current.first_cycle = vif.cycle;
    if (beat == current.seq_beat()) begin
      current.seq_cycle = vif.cycle;
      last_seq = vif.cycle;
      have_seq = 1'b1;
    end
    last = beat == current.beats() - 1;
    vif.tap_tvalid[port] = 1'b1;
    vif.tap_tdata[port][7:0] = current.octets[2*beat];
    if (2 * beat + 1 < current.octets.size()) begin
      vif.tap_tdata[port][15:8] = current.octets[2*beat+1];
      vif.tap_tkeep[port] = 2'b11;
    end else begin
      vif.tap_tdata[port][15:8] = 8'($urandom);
      vif.tap_tkeep[port] = 2'b01;
    end
    vif.tap_tlast[port] = last;
    vif.tap_tuser[port] = last ? current.mac_error : 1'($urandom);

    // Advance to the next beat or finish
    if (last) begin
      current.tlast_cycle = vif.cycle;
      current.done = 1'b1;
      last_tlast = vif.cycle;
      have_tlast = 1'b1;
      frames_sent++;
      current = null;
    end else begin
      beat++;
      if (current.gaps_before.exists(beat)) gap_left = current.gaps_before[beat];
      else if (current.gap_percent > 0 && $urandom_range(0, 99) < current.gap_percent)
        gap_left = $urandom_range(1, 3);
      else gap_left = 0;
    end
  endfunction
endclass
