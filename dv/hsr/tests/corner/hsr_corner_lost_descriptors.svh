// Frames around descriptors lost to the tap rule

class hsr_corner_lost_descriptors extends dmp_hsr_corner_test;
  bit [15:0] seq;
  int lost[NUM_RING];
  int heads_lost;
  int ends_lost;
  int end_first;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // Tagged frame of a length with a good tag, cut after the SeqNr when shorter than the header
  function dmp_hsr_model_octets_t tagged_frame(int port, int length);
    dmp_hsr_frame result = frame(ENCAP_HSR, node(150 + port), seq++, length);
    result.path = {3'd0, port == PORT_B};
    if (result.lsdu_size() + 14 > length) begin
      result.lsdu_error  = length - 14 - result.lsdu_size();
      result.truncate_to = length;
    end
    return result.octets();
  endfunction

  // Frames at offsets from a start cycle, then a 40-octet frame at the first start at which
  // both of its descriptors keep the rule as measured from the kept ones
  task run_pattern(string name, int port, int phase, int offsets[$], int lengths[$]);
    longint start = env.slot_of(KIND_A_HEAD, env.cycle() + 40) + phase;
    longint last_head = -1000;
    longint last_end = -1000;
    longint next_free = start;
    dmp_hsr_tap_job jobs[$];
    bit head_kept[$];
    bit end_kept[$];
    bit [2:0] forward_dest = port == PORT_A ? 3'b010 : 3'b001;
    dmp_hsr_kind_e head_kind = port == PORT_A ? KIND_A_HEAD : KIND_B_HEAD;
    dmp_hsr_kind_e end_kind = port == PORT_A ? KIND_A_END : KIND_B_END;
    longint last_start;

    // Closing frame
    last_start = start + offsets[offsets.size()-1] + (lengths[lengths.size()-1] + 1) / 2;
    offsets.push_back(-1);
    lengths.push_back(40);

    foreach (offsets[i]) begin
      longint first = start + offsets[i];
      int beats = (lengths[i] + 1) / 2;
      bit is_tagged = lengths[i] >= 18;
      longint seq_beat;
      longint tlast;
      dmp_hsr_tap_job job;
      dmp_hsr_model_octets_t octets = '{8'h01};
      if (offsets[i] < 0) begin
        first = last_start;
        if (last_head + TAP_SPACING - 8 > first) first = last_head + TAP_SPACING - 8;
        if (last_end + TAP_SPACING - beats + 1 > first) first = last_end + TAP_SPACING - beats + 1;
      end
      if (first < next_free) error($sformatf("%s: frame %0d overlaps the one before", name, i));
      seq_beat = first + 8;
      tlast = first + beats - 1;
      next_free = tlast + 1;

      // Tap rule as measured from the last kept descriptor of each kind
      head_kept.push_back(is_tagged && seq_beat - last_head >= TAP_SPACING);
      end_kept.push_back(tlast - last_end >= TAP_SPACING);
      if (head_kept[i]) last_head = seq_beat;
      else if (is_tagged) begin
        lost[port]++;
        heads_lost++;
      end
      if (end_kept[i]) last_end = tlast;
      else begin
        lost[port]++;
        ends_lost++;
      end

      if (is_tagged) octets = tagged_frame(port, lengths[i]);
      job = env.send_at(port, octets, first);
      job.break_tap_rule = 1'b1;
      jobs.push_back(job);
    end
    env.wait_verdicts();

    // Expected verdicts, each frame a new key
    foreach (jobs[i]) begin
      string what = $sformatf(
          "%s on %s, phase %0d, frame %0d of %0d octets",
          name,
          port == PORT_A ? "A" : "B",
          phase,
          i,
          lengths[i]
      );
      if (lengths[i] < 18) begin
        if (end_kept[i]) expect_end_edit(what, port, jobs[i], 3'b000, EDIT_NONE, REASON_UNTAGGED);
        else expect_no_end(what, port, jobs[i]);
        continue;
      end
      if (!head_kept[i]) expect_head_lost(what, port, jobs[i]);
      if (!end_kept[i]) expect_no_end(what, port, jobs[i]);
      if (head_kept[i] && end_kept[i] && slot_for(
              end_kind, jobs[i].tlast_cycle
          ) < slot_for(
              head_kind, jobs[i].seq_cycle
          )) begin
        end_first++;
        expect_head(what, port, jobs[i], 1'b0, REASON_FRAME_ENDED);
        expect_end_edit(what, port, jobs[i], 3'b100 | forward_dest, EDIT_STRIP, REASON_ACCEPT);
        continue;
      end
      if (head_kept[i]) expect_head(what, port, jobs[i], 1'b1, REASON_ACCEPT);
      if (end_kept[i])
        expect_end_edit(what, port, jobs[i], head_kept[i] ? 3'b100 : 3'b100 | forward_dest,
                        EDIT_STRIP, REASON_ACCEPT);
    end
  endtask

  task body();
    seq = 16'h2000;
    env.configure(1'b0, 1'b1);

    for (int port = 0; port < NUM_RING; port++) begin
      for (int phase = 0; phase < SLOT_PERIOD; phase++) begin
        run_pattern("runt, head lost, end lost", port, phase, '{0, 9, 29}, '{18, 40, 1});
        run_pattern("head lost", port, phase, '{0, 9}, '{18, 40});
        run_pattern("end lost", port, phase, '{0, 20}, '{40, 22});
        run_pattern("both lost", port, phase, '{0, 9}, '{18, 18});
        run_pattern("mixed losses", port, phase, '{0, 9, 10, 11, 31, 40}, '{18, 1, 1, 40, 18, 1});
        run_pattern("five ends lost", port, phase, '{0, 9, 10, 11, 12, 13}, '{18, 1, 1, 1, 1, 1});
      end
      progress($sformatf("%s: six loss patterns at every phase", port == PORT_A ? "A" : "B"));
    end
    progress($sformatf(
             "%0d head and %0d end descriptors lost, %0d kept runts with the end token first",
             heads_lost,
             ends_lost,
             end_first
             ));
    if (end_first == 0) error("no runt had its end token first");

    env.wait_verdicts();
    expect_counter(CNT_OVERRUN_A, 32'(lost[PORT_A]));
    expect_counter(CNT_OVERRUN_B, 32'(lost[PORT_B]));
    env.read_counters();
    env.check_table(16);
  endtask
endclass
