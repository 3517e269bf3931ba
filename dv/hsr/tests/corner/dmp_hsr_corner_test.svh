// Corner-case test base

// Verdicts as the block gave them, by port and cycle
typedef struct {
  bit forward;
  dmp_hsr_reason_e reason;
} corner_head_seen_t;

typedef struct {
  dmp_hsr_dest_t   dest;
  dmp_hsr_edit_e   edit;
  dmp_hsr_reason_e reason;
  bit [SEQ_W-1:0]  seq;
  bit [LSDU_W-1:0] lsdu_size;
} corner_end_seen_t;

virtual class dmp_hsr_corner_test extends dmp_hsr_top_test;
  string name;
  dmp_hsr_pcap_writer pcap;
  dmp_hsr_tshark_check tshark;
  dmp_hsr_tap_plan plan;
  int hand_checks;
  int hand_errors;

  corner_head_seen_t heads_seen[NUM_RING][longint];
  corner_end_seen_t ends_seen[NUM_TAPS][longint];
  bit keep_verdicts;

  function new(dmp_hsr_env env, string name);
    int seed = 1;
    super.new(env);
    this.name = name;
    void'($value$plusargs("verilator+seed+%d", seed));
    pcap = new({"build/pcap/", name, $sformatf(".seed%0d.pcap", seed)});
    tshark = new();
    plan = new();
    keep_verdicts = 1'b1;
  endfunction

  // Reset, then the body with the verdicts recorded
  task run();
    env.start();
    fork
      watch_verdicts();
    join_none
    env.reset(8);
    env.wait_ready();
    body();
    if (hand_checks != 0)
      progress(
          $sformatf(
          "%0d expectations worked from the specification, %0d failed", hand_checks, hand_errors));
    env.finish();
  endtask

  function void error(string text);
    dmp_hsr_report::error(env.cycle(), text);
  endfunction

  // Record every verdict the block gives
  task watch_verdicts();
    forever begin
      @(negedge env.vif.clk);
      #1;
      if (!keep_verdicts) continue;
      for (int p = 0; p < NUM_RING; p++) begin
        if (env.vif.verdict_head_valid[p] === 1'b1)
          heads_seen[p][env.vif.cycle] = '{
              forward: env.vif.verdict_head_forward[p],
              reason: env.vif.verdict_head_reason[p]
          };
      end
      for (int p = 0; p < NUM_TAPS; p++) begin
        if (env.vif.verdict_end_valid[p] === 1'b1)
          ends_seen[p][env.vif.cycle] = '{
              dest: env.vif.verdict_end_dest[p],
              edit: env.vif.verdict_end_edit[p],
              reason: env.vif.verdict_end_reason[p],
              seq: env.vif.verdict_end_seq[p],
              lsdu_size: env.vif.verdict_end_lsdu_size[p]
          };
      end
    end
  endtask

  function void forget_verdicts();
    foreach (heads_seen[p]) heads_seen[p].delete();
    foreach (ends_seen[p]) ends_seen[p].delete();
  endfunction

  // Verdicts of a frame sent as job, false when the block gave none
  function bit head_of(int port, dmp_hsr_tap_job job, output corner_head_seen_t seen);
    longint cycle = job.seq_cycle + HEAD_LATENCY;
    seen = '{forward: 1'b0, reason: REASON_ACCEPT};
    if (port > PORT_B || job.seq_cycle < 0 || !heads_seen[port].exists(cycle)) return 1'b0;
    seen = heads_seen[port][cycle];
    return 1'b1;
  endfunction

  function bit end_of(int port, dmp_hsr_tap_job job, output corner_end_seen_t seen);
    longint cycle = job.tlast_cycle + END_LATENCY;
    seen = '{dest: '0, edit: EDIT_NONE, reason: REASON_ACCEPT, seq: '0, lsdu_size: '0};
    if (job.tlast_cycle < 0 || !ends_seen[port].exists(cycle)) return 1'b0;
    seen = ends_seen[port][cycle];
    return 1'b1;
  endfunction

  // Expectations worked by hand from the specification
  function void hand_fail(string text);
    hand_errors++;
    error(text);
  endfunction

  function void expect_head(string what, int port, dmp_hsr_tap_job job, bit forward,
                            dmp_hsr_reason_e reason);
    corner_head_seen_t seen;
    hand_checks++;
    if (!head_of(port, job, seen)) hand_fail($sformatf("%s: no head verdict", what));
    else if (seen.forward != forward || seen.reason != reason)
      hand_fail($sformatf(
                "%s: head verdict forward %0d %s, expected forward %0d %s",
                what,
                seen.forward,
                seen.reason.name(),
                forward,
                reason.name()
                ));
  endfunction

  function void expect_no_head(string what, int port, dmp_hsr_tap_job job);
    hand_checks++;
    if (port > PORT_B) return;
    for (
        longint cycle = job.first_cycle + HEAD_LATENCY;
        cycle <= job.tlast_cycle + HEAD_LATENCY;
        cycle++
    ) begin
      if (heads_seen[port].exists(cycle)) begin
        hand_fail($sformatf("%s: head verdict in cycle %0d, expected none", what, cycle));
        break;
      end
    end
  endfunction

  function void expect_end(string what, int port, dmp_hsr_tap_job job, bit [2:0] dest,
                           dmp_hsr_reason_e reason);
    corner_end_seen_t seen;
    hand_checks++;
    if (!end_of(port, job, seen)) hand_fail($sformatf("%s: no end verdict", what));
    else if (seen.dest != dest || seen.reason != reason)
      hand_fail($sformatf(
                "%s: end verdict dest %03b %s, expected dest %03b %s",
                what,
                seen.dest,
                seen.reason.name(),
                dest,
                reason.name()
                ));
  endfunction

  // End verdict with its edit and LSDU size as well
  function void expect_end_edit(string what, int port, dmp_hsr_tap_job job, bit [2:0] dest,
                                dmp_hsr_edit_e edit, dmp_hsr_reason_e reason,
                                bit [LSDU_W-1:0] lsdu_size = '0);
    corner_end_seen_t seen;
    hand_checks++;
    if (!end_of(port, job, seen)) hand_fail($sformatf("%s: no end verdict", what));
    else if (seen.dest != dest || seen.edit != edit || seen.reason != reason ||
             seen.lsdu_size != lsdu_size)
      hand_fail($sformatf(
                "%s: end verdict dest %03b edit %0d %s size %0d, expected dest %03b edit %0d %s size %0d",
                what,
                seen.dest,
                seen.edit,
                seen.reason.name(),
                seen.lsdu_size,
                dest,
                edit,
                reason.name(),
                lsdu_size
                ));
  endfunction

  // No verdict in the cycle that a kept descriptor would have given one
  function void expect_no_end(string what, int port, dmp_hsr_tap_job job);
    hand_checks++;
    if (ends_seen[port].exists(job.tlast_cycle + END_LATENCY))
      hand_fail($sformatf(
                "%s: end verdict in cycle %0d, expected none", what, job.tlast_cycle + END_LATENCY
                ));
  endfunction

  function void expect_head_lost(string what, int port, dmp_hsr_tap_job job);
    hand_checks++;
    if (heads_seen[port].exists(job.seq_cycle + HEAD_LATENCY))
      hand_fail($sformatf(
                "%s: head verdict in cycle %0d, expected none", what, job.seq_cycle + HEAD_LATENCY
                ));
  endfunction

  // Counters as the block holds them; the monitor also compares each with the model
  task read_counter(dmp_hsr_counter_e counter, output bit [31:0] value);
    env.host.read(REG_COUNTERS + 12'(4 * int'(counter)), value);
  endtask

  task expect_counter(dmp_hsr_counter_e counter, bit [31:0] expected);
    bit [31:0] value;
    read_counter(counter, value);
    hand_checks++;
    if (value != expected)
      hand_fail($sformatf("%s is %0d, expected %0d", counter.name(), value, expected));
  endtask

  // Slot of a kind for a beat in cycle t
  function longint slot_for(dmp_hsr_kind_e kind, longint beat);
    return env.slot_of(kind, beat + SLOT_LEAD);
  endfunction

  // Cycle whose slot of kind k is the first at or after the beat, minus lead cycles
  function longint beat_for_slot(dmp_hsr_kind_e kind, longint earliest, int phase = 0);
    return env.slot_of(kind, earliest + SLOT_LEAD) - SLOT_LEAD - phase;
  endfunction

  // Whether the end token of a sent frame is taken before its head token
  function bit end_token_first(int port, dmp_hsr_tap_job job);
    if (port > PORT_B || job.seq_cycle < 0) return 1'b0;
    return slot_for(
        port == PORT_A ? KIND_A_END : KIND_B_END, job.tlast_cycle
    ) < slot_for(
        port == PORT_A ? KIND_A_HEAD : KIND_B_HEAD, job.seq_cycle
    );
  endfunction

  // Copies of the node models onto the taps
  function dmp_hsr_tap_job send_copy(dmp_hsr_copy copy);
    return env.send_at(copy.port, copy.frame.octets(), copy.start_cycle, copy.frame.mac_error);
  endfunction

  // Redundancy fields of a frame as the model parses them
  function dmp_hsr_pcap_view_t view_of(dmp_hsr_octets_t octets, int port, bit fcs_present, bit prp);
    dmp_hsr_model_frame parsed = new(0, port, 0);
    dmp_hsr_pcap_view_t view;
    int v;
    int n;
    parsed.octets = octets;
    parsed.parse(fcs_present);
    v = parsed.vlan;
    n = parsed.length;
    view.length_known = n >= 14 + v + 2 && {parsed.octet(12 + v), parsed.octet(13 + v)} == 16'h88B8;
    if (!prp && parsed.hsr_tagged) begin
      view.encap = ENCAP_HSR;
      view.complete = parsed.tag_complete;
      view.good = parsed.tag_good;
      view.seq = parsed.tag_seq;
      view.path = parsed.octet(14 + v) >> 4;
      view.lsdu_size = int'({parsed.octet(14 + v) & 8'h0F, parsed.octet(15 + v)});
    end else if (prp && n >= 20 + v && {parsed.octet(
            n - 2
        ), parsed.octet(
            n - 1
        )} == PRP_SUFFIX) begin
      view.encap = ENCAP_PRP;
      view.complete = 1'b1;
      view.good = parsed.trailer_good;
      view.seq = parsed.trailer_seq;
      view.path = parsed.trailer_lan;
      view.lsdu_size = int'({parsed.octet(n - 4) & 8'h0F, parsed.octet(n - 3)});
    end else begin
      view.encap = ENCAP_NONE;
    end
    return view;
  endfunction

  // Capture a frame as the model reads it, the FCS left out
  function void capture(dmp_hsr_octets_t octets, longint cycle, int port, bit fcs_present, bit prp,
                        string note = "");
    dmp_hsr_octets_t trimmed = octets;
    dmp_hsr_pcap_view_t view = view_of(octets, port, fcs_present, prp);
    if (fcs_present) repeat (FCS_OCTETS) if (trimmed.size() != 0) void'(trimmed.pop_back());
    pcap.add(trimmed, cycle, view, note);
  endfunction

  // Wait for the verdicts, then read the counters and some of the table
  task settle(string text);
    env.wait_verdicts();
    env.read_counters();
    progress(text);
  endtask
endclass
