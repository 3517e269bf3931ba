// Random frames at the length limit and bursts that break the tap rule

class hsr_top_random_limits extends dmp_hsr_top_test;
  bit head_descriptors;
  int burst_percent;
  int bursts;
  int planned_overruns;
  int patterns[string];
  int lengths_seen[string];

  // Descriptors lost in bursts, for the phase figures at the end
  dmp_hsr_tap_job lost_jobs[$];
  bit lost_heads[$];
  bit lost_ends[$];
  bit lost_pattern[$];
  bit [15:0] seq_of[int];

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Tap lengths, most of them around the 4,095-octet count limit
  function int tap_length();
    int choice = $urandom_range(0, 99);
    if (choice < 45) return $urandom_range(4086, 4104);
    if (choice < 57) return $urandom_range(4105, 4400);
    if (choice < 61) return $urandom_range(4401, 6000);
    if (choice < 82) return $urandom_range(60, 1600);
    return $urandom_range(24, 59);
  endfunction

  // N as the specification counts it
  function int counted_length(int octets);
    int length = octets - (fcs ? int'(FCS_OCTETS) : 0);
    if (length < 0) length = 0;
    return length > MAX_LENGTH ? MAX_LENGTH : length;
  endfunction

  function void note_length(int port, int octets);
    string names[NUM_TAPS] = '{"A", "B", "I"};
    if (octets >= 4086 && octets <= 4104)
      lengths_seen[$sformatf("%s, FCS %0d", names[port], fcs)]++;
  endfunction

  // LSDU size field: mostly the good one, else values a wrong length count would give
  function void set_lsdu(dmp_hsr_frame result, int octets);
    int good = counted_length(octets) - 14 - result.vlan_octets();
    int natural = result.lsdu_size();
    int value;
    int choice = $urandom_range(0, 99);
    if (choice < 55) value = good;
    else if (choice < 65) value = natural;
    else if (choice < 73) value = good - 4;
    else if (choice < 81) value = good + 4;
    else if (choice < 90) value = $urandom_range(0, 1) ? good + 1 : good - 1;
    else value = $urandom_range(0, 4095);
    result.lsdu_error = int'(LSDU_W'(value)) - natural;
  endfunction

  // A frame of exactly this many octets on the tap
  function dmp_hsr_frame shaped(dmp_hsr_encap_e encap, bit [47:0] source, bit [15:0] seq,
                                int octets, bit vlan);
    dmp_hsr_frame result = frame(encap, source, seq, octets);
    result.vlan_tagged = vlan;
    result.vid = 12'($urandom_range(1, 4094));
    result.path = {3'($urandom), 1'b0};
    result.lan_id = LAN_ID_A;
    if (result.octets().size() > octets) result.truncate_to = octets;
    return result;
  endfunction

  function bit [15:0] next_key(int index);
    if (!seq_of.exists(index)) seq_of[index] = 16'($urandom);
    return seq_of[index]++;
  endfunction

  // Both copies of a ring frame, one of them now and then missing, faulty or changed
  task ring_pair(longint start, int octets = -1);
    int index = $urandom_range(1, 16);
    bit [47:0] source = node(index);
    bit [15:0] seq = next_key(index);
    bit vlan = $urandom_range(0, 99) < 25;
    int skew = $urandom_range(0, 99) < 30 ? $urandom_range(0, 24) : $urandom_range(0, 400);
    int missing = $urandom_range(0, 99) < 10 ? $urandom_range(0, 1) : -1;
    dmp_hsr_encap_e encap = prp_traffic ? ENCAP_PRP : ENCAP_HSR;
    dmp_hsr_frame copy_a;
    dmp_hsr_frame copy_b;
    if (octets < 0) octets = tap_length();
    if ($urandom_range(0, 99) < 6) encap = ENCAP_NONE;
    copy_a = shaped(encap, source, seq, octets, vlan);
    if (encap == ENCAP_NONE && $urandom_range(0, 3) == 0) copy_a.destination = 48'h0180_C200_000E;
    set_lsdu(copy_a, octets);
    copy_b = copy_a.clone();
    copy_b.path[0] = 1'b1;
    copy_b.lan_id = LAN_ID_B;
    if ($urandom_range(0, 99) < 20) set_lsdu(copy_b, octets);
    if (prp_traffic && $urandom_range(0, 99) < 5) copy_b.lan_id = LAN_ID_A;

    // Copies, B first now and then
    if ($urandom_range(0, 1)) skew = -skew;
    if (missing != 0) begin
      void'(env.send(
          PORT_A, copy_a.octets(), skew < 0 ? start - skew : start, $urandom_range(0, 99) < 6
      ));
      note_length(PORT_A, octets);
    end
    if (missing != 1) begin
      void'(env.send(
          PORT_B, copy_b.octets(), skew < 0 ? start : start + skew, $urandom_range(0, 99) < 6
      ));
      note_length(PORT_B, octets);
    end
  endtask

  // Frame from I, which the switch tags or trails with the LSDU size of the verdict
  function dmp_hsr_model_octets_t interlink_frame(int octets);
    int choice = $urandom_range(0, 99);
    dmp_hsr_frame result = shaped(
        choice < 5 ? ENCAP_HSR : ENCAP_NONE,
        node(
            100 + $urandom_range(0, 3)
        ),
        next_key(
            0
        ),
        octets,
        $urandom_range(
            0, 99) < 25
    );
    if (choice >= 5 && choice < 10) result.destination = 48'h0180_C200_0003;
    note_length(PORT_I, octets);
    return result.octets();
  endfunction

  // Short frame for a burst; a tagged one ends on, just before or after its SeqNr
  function dmp_hsr_model_octets_t short_frame(int port, int octets, bit with_tag);
    dmp_hsr_frame result;
    if (port == PORT_I || !with_tag)
      result = shaped(ENCAP_NONE, node(60 + port), 16'h0, octets, 1'b0);
    else result = shaped(ENCAP_HSR, node(60 + port), next_key(60 + port), octets, 1'b0);
    if (result.encap == ENCAP_HSR) set_lsdu(result, octets);
    return result.octets();
  endfunction

  // Whether a frame makes a head descriptor, as the parser sees it
  function bit makes_head(int port, dmp_hsr_tap_job job);
    int vlan = job.seq_beat() == 10 ? 4 : 0;
    if (port == PORT_I || !head_descriptors || job.octets.size() < 18 + vlan) return 1'b0;
    return job.octets[12+vlan] == 8'h89 && job.octets[13+vlan] == 8'h2F;
  endfunction

  // Mark which descriptors of a burst the tap rule drops. The first frame keeps the rule,
  // and the driver puts the others back to back after the given idle cycles.
  function void plan(int port, dmp_hsr_tap_job jobs[$], int gaps[$], ref bit head_lost[$],
                     ref bit end_lost[$]);
    longint next_first = 0;
    longint kept_head = -1000;
    longint kept_end = -1000;
    head_lost.delete();
    end_lost.delete();
    foreach (jobs[i]) begin
      longint first = next_first + (i == 0 ? 0 : gaps[i]);
      longint head_beat = first + jobs[i].seq_beat();
      longint end_beat = first + jobs[i].beats() - 1;
      bit head = makes_head(port, jobs[i]);
      head_lost.push_back(head && head_beat - kept_head < TAP_SPACING);
      end_lost.push_back(end_beat - kept_end < TAP_SPACING);
      if (head && !head_lost[i]) kept_head = head_beat;
      if (!end_lost[i]) kept_end = end_beat;
      next_first = end_beat + 1;
    end
  endfunction

  function void add(ref int octets[$], ref bit with_tag[$], ref int gaps[$], input int length,
                    input bit tag, input int gap);
    octets.push_back(length);
    with_tag.push_back(tag);
    gaps.push_back(gap);
  endfunction

  // Lengths of one burst pattern, the first frame keeping the rule
  function void pattern_lengths(int pattern, ref int octets[$], ref bit with_tag[$],
                                ref int gaps[$]);
    int choices[15] = '{1, 2, 3, 6, 12, 13, 14, 17, 18, 19, 20, 21, 24, 30, 40};
    octets.delete();
    with_tag.delete();
    gaps.delete();
    case (pattern)
      // Head lost, end kept
      0: begin
        add(octets, with_tag, gaps, 18, 1'b1, 0);
        add(octets, with_tag, gaps, $urandom_range(24, 60), 1'b1, $urandom_range(0, 2));
      end
      // End lost
      1: begin
        add(octets, with_tag, gaps, $urandom_range(18, 60), 1'($urandom), 0);
        add(octets, with_tag, gaps, $urandom_range(1, 22), 1'($urandom), $urandom_range(0, 3));
      end
      // Both lost on the SeqNr beat
      2: begin
        add(octets, with_tag, gaps, 18, 1'b1, 0);
        add(octets, with_tag, gaps, 18, 1'b1, $urandom_range(0, 2));
      end
      // Head lost, then a one-octet frame that loses its end
      3: begin
        add(octets, with_tag, gaps, 18, 1'b1, 0);
        add(octets, with_tag, gaps, $urandom_range(24, 44), 1'b1, $urandom_range(0, 2));
        add(octets, with_tag, gaps, 1, 1'b0, $urandom_range(0, 1));
      end
      // Back-to-back one-octet frames
      4: begin
        add(octets, with_tag, gaps, $urandom_range(18, 40), 1'($urandom), 0);
        repeat ($urandom_range(2, 6)) add(octets, with_tag, gaps, 1, 1'b0, $urandom_range(0, 1));
      end
      // A run of short frames of every kind
      default: begin
        add(octets, with_tag, gaps, $urandom_range(18, 40), 1'b1, 0);
        repeat ($urandom_range(
            3, 8
        ))
        add(octets, with_tag, gaps, choices[$urandom_range(0, 14)], $urandom_range(0, 99) < 70,
            $urandom_range(0, 99) < 70 ? 0 : $urandom_range(1, 4));
      end
    endcase
  endfunction

  // A burst that breaks the tap rule, then a well-formed frame on the same port
  task burst(int port, longint start);
    int pattern = $urandom_range(0, 5);
    int octets[$];
    bit with_tag[$];
    int gaps[$];
    bit head_lost[$];
    bit end_lost[$];
    dmp_hsr_tap_job jobs[$];
    dmp_hsr_tap_job job;
    bit fixed;
    if ((pattern == 0 || pattern == 3) && !head_descriptors) pattern = 1;
    pattern_lengths(pattern, octets, with_tag, gaps);

    // A kept frame from I must reach past its FCS, so that its length is defined
    do begin
      jobs.delete();
      foreach (octets[i]) begin
        job = new(short_frame(port, octets[i], with_tag[i]));
        jobs.push_back(job);
      end
      plan(port, jobs, gaps, head_lost, end_lost);
      fixed = 1'b1;
      foreach (jobs[i]) begin
        if (port == PORT_I && fcs && !end_lost[i] && octets[i] < 4) begin
          octets[i] = 4;
          fixed = 1'b0;
        end
      end
    end while (!fixed);

    // Queue the burst and note the patterns that it makes
    foreach (jobs[i]) begin
      bit ended_before = i + 1 < jobs.size() && octets[i+1] == 1 && end_lost[i+1];
      jobs[i].start_cycle = i == 0 ? start : 0;
      jobs[i].break_tap_rule = i != 0;
      if (gaps[i] != 0) jobs[i].gaps_before[0] = gaps[i];
      env.taps[port].queue_job(jobs[i]);
      planned_overruns += int'(head_lost[i]) + int'(end_lost[i]);
      if (head_lost[i] || end_lost[i]) begin
        lost_jobs.push_back(jobs[i]);
        lost_heads.push_back(head_lost[i]);
        lost_ends.push_back(end_lost[i]);
        lost_pattern.push_back(head_lost[i] && !end_lost[i] && ended_before);
      end
      if (head_lost[i] && end_lost[i]) patterns["both descriptors lost"]++;
      else if (head_lost[i]) patterns["head lost, end kept"]++;
      else if (end_lost[i]) patterns["end lost"]++;
      if (head_lost[i] && !end_lost[i] && ended_before)
        patterns["head lost, then a one-octet frame lost its end"]++;
      if (i != 0 && octets[i] == 1 && octets[i-1] == 1 && end_lost[i] && end_lost[i-1])
        patterns["back-to-back one-octet frames lost"]++;
    end
    if (pattern == 5) patterns["run of short frames"]++;
    bursts++;

    // The next well-formed frame on that port
    if (port == PORT_I) void'(env.send(PORT_I, interlink_frame($urandom_range(60, 200)), start));
    else begin
      int octets_next = $urandom_range(0, 1) ? $urandom_range(60, 200) : tap_length();
      int index = $urandom_range(1, 16);
      dmp_hsr_frame result = shaped(
          prp_traffic ? ENCAP_PRP : ENCAP_HSR, node(index), next_key(index), octets_next, 1'b0
      );
      result.lsdu_error = counted_length(octets_next) - 14 - result.lsdu_size();
      result.path[0] = port == PORT_B;
      result.lan_id = port == PORT_B ? LAN_ID_B : LAN_ID_A;
      void'(env.send(port, result.octets(), start));
    end
  endtask

  // Host reads of random buckets and of counters while traffic runs
  task host_reads();
    bit [31:0] words[4*NUM_WAYS];
    env.wait_cycles(20);
    while (traffic_running) begin
      env.wait_cycles($urandom_range(300, 3000));
      if (!traffic_running) break;
      env.host.read_bucket($urandom_range(0, NUM_BUCKETS - 1), words);
      env.host.read(REG_COUNTERS + 12'(4 * $urandom_range(0, NUM_COUNTERS - 1)), words[0]);
    end
  endtask

  task random_traffic(int events);
    longint now = env.cycle() + 8;
    traffic_running = 1'b1;
    for (int i = 0; i < events; i++) begin
      int choice = $urandom_range(0, 99);
      if (now < env.cycle() + 8) now = env.cycle() + 8;
      if (choice < burst_percent) burst($urandom_range(0, 2), now);
      else if (choice < burst_percent + (100 - burst_percent) * 3 / 4) ring_pair(now);
      else begin
        int octets = tap_length();
        void'(env.send(PORT_I, interlink_frame(octets), now, $urandom_range(0, 99) < 8));
      end
      now += $urandom_range(20, 600);

      // Keep a short queue on every tap
      while (now > env.cycle() + 400 || env.taps[PORT_A].jobs.size() > 12 ||
             env.taps[PORT_B].jobs.size() > 12 || env.taps[PORT_I].jobs.size() > 12)
      env.wait_cycles(50);
    end
    traffic_running = 1'b0;
  endtask

  task phase(string name, bit prp, bit cut_through, bit fcs_present, int events, int percent);
    prp_traffic = prp;
    fcs = fcs_present;
    head_descriptors = !prp && cut_through;
    burst_percent = percent;
    env.configure(prp, cut_through, fcs, $urandom_range(0, 1), 3'($urandom));
    fork
      random_traffic(events);
      host_reads();
    join
    env.wait_verdicts();
    progress($sformatf(
             "%s: %0d bursts, %0d overruns planned, %0d in the model",
             name,
             bursts,
             planned_overruns,
             env.model.overruns
             ));
    env.read_counters();
    env.check_table(24);
  endtask

  // Phases of the slot period at which the bursts lost descriptors
  function void check_phases();
    int heads[PERIOD];
    int ends[PERIOD];
    int pattern_heads[PERIOD];
    string line_heads = "";
    string line_ends = "";
    string line_pattern = "";
    foreach (lost_jobs[i]) begin
      int head_phase = int'((lost_jobs[i].seq_cycle - env.model.ready_cycle) % PERIOD);
      int end_phase = int'((lost_jobs[i].tlast_cycle - env.model.ready_cycle) % PERIOD);
      if (lost_heads[i]) heads[head_phase]++;
      if (lost_ends[i]) ends[end_phase]++;
      if (lost_pattern[i]) pattern_heads[head_phase]++;
    end
    for (int p = 0; p < PERIOD; p++) begin
      line_heads = {line_heads, $sformatf(" %0d", heads[p])};
      line_ends = {line_ends, $sformatf(" %0d", ends[p])};
      line_pattern = {line_pattern, $sformatf(" %0d", pattern_heads[p])};
      if (heads[p] == 0 || ends[p] == 0 || pattern_heads[p] == 0)
        dmp_hsr_report::error(env.cycle(), $sformatf(
                              "a loss pattern never came at phase %0d of the period", p));
    end
    progress({"lost heads by phase:", line_heads});
    progress({"lost ends by phase:", line_ends});
    progress({"heads lost before a lost one-octet end, by phase:", line_pattern});
  endfunction

  // Frames near the count limit on every port, with and without the FCS
  function void check_lengths();
    string names[NUM_TAPS] = '{"A", "B", "I"};
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < NUM_TAPS; p++) begin
        string name = $sformatf("%s, FCS %0d", names[p], f);
        progress($sformatf(
                 "frames of 4,086 to 4,104 octets on %s: %0d",
                 name,
                 lengths_seen.exists(
                     name
                 ) ? lengths_seen[name] : 0
                 ));
        if (!lengths_seen.exists(name))
          dmp_hsr_report::error(env.cycle(), {"no frame near the limit on ", name});
      end
    end
  endfunction

  task body();
    env.reset(8);
    env.wait_ready();
    env.host.write(REG_IRQ_ENABLE, 32'h3);

    phase("HSR with cut-through and FCS", 1'b0, 1'b1, 1'b1, 300, 30);
    phase("HSR with cut-through", 1'b0, 1'b1, 1'b0, 250, 30);
    phase("PRP with FCS", 1'b1, 1'b1, 1'b1, 250, 25);
    phase("HSR without cut-through, with FCS", 1'b0, 1'b0, 1'b1, 200, 25);
    phase("PRP", 1'b1, 1'b1, 1'b0, 200, 25);
    phase("HSR with cut-through and FCS, bursts first", 1'b0, 1'b1, 1'b1, 500, 60);

    foreach (patterns[name]) progress($sformatf("pattern '%s': %0d", name, patterns[name]));
    check_lengths();
    check_phases();
    if (planned_overruns != env.model.overruns)
      dmp_hsr_report::error(
          env.cycle(), $sformatf(
          "%0d overruns planned, the model counted %0d", planned_overruns, env.model.overruns));
    env.require_cover('{"overrun head", "overrun end", "both descriptors of one beat lost",
                      "end token forwards after a lost head", "end token before its head token",
                      "take-back leaves the entry free"});
  endtask
endclass
