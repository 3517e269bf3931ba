// Corner-case test base

// A frame planned for a chosen tlast cycle, with the reason worked out by hand
typedef struct {
  int port;
  longint t0;
  int expected;
  string text;
} planned_frame_t;

// A record as read from the queue head
typedef struct {
  bit [31:0] info;
  longint unsigned timestamp;
  record_t expected;
  longint cycle;
} queue_read_t;

virtual class dmp_corner_test;
  dmp_env env;
  virtual dmp_tb_if vif;
  string name;
  dmp_pcap_writer pcap;
  dmp_tshark_check tshark;

  // Tap timeline
  longint port_last_tlast[NUM_PORTS];
  int frames_sent;

  // Records read by the test
  queue_read_t records_read[$];
  bit reader_enabled;
  bit reader_busy;
  int reader_interval;
  int record_mismatches;
  int record_decreases;
  int alarm_early;
  int alarms_measured;
  longint unsigned alarm_lateness_max_ns;
  longint unsigned last_record_ts;

  // Verdicts seen on the ports, by subscription and reason
  int verdicts_by_sub[int][int];
  int verdicts_by_reason[NUM_REASONS];
  int predicted_by_sub[int][int];
  int predicted_by_reason[NUM_REASONS];
  bit predicted_counted[int];
  int last_reason[NUM_PORTS];
  int port_verdicts[NUM_PORTS];
  int last_sub[NUM_PORTS];
  int verdicts_seen;
  int expectations_checked;
  dmp_tap_job last_job;

  // Verdicts seen, by cycle and port
  int reason_at[longint];

  // Frames planned in chosen cycles, checked by check_plans
  planned_frame_t plans[$];

  function new(dmp_env env, string name);
    int seed = 1;
    string cases;
    this.env  = env;
    this.vif  = env.vif;
    this.name = name;

    // Name the capture after the seed and case group, so parallel runs of one test keep apart
    void'($value$plusargs("verilator+seed+%d", seed));
    if (!$value$plusargs("CASES=%s", cases)) cases = "";
    if (cases != "") cases = {".", cases};
    pcap = new({"build/pcap/", name, cases, $sformatf(".seed%0d.pcap", seed)});
    tshark = new();
    reader_interval = 16;
    foreach (port_last_tlast[p]) port_last_tlast[p] = -100;
  endfunction

  pure virtual task body();

  function void error(string text);
    dmp_report::error(vif.cycle, text);
  endfunction

  function void note(string text);
    $display("[%0d] %s", vif.cycle, text);
  endfunction

  // Reset, body, capture check and the verdict line
  task run();
    if (!pcap.open()) error("capture file could not be opened");
    env.start();
    fork
      verdict_monitor();
      reader_loop();
    join_none
    env.reset(10);
    env.wait_ready();
    body();
    reader_enabled = 1'b0;
    drain_queue();
    check_capture();
    env.finish();
  endtask

  // Decode the capture with tshark and compare with the model
  task check_capture();
    int differences;
    env.wait_verdicts();
    differences = tshark.run(pcap);
    if (differences != 0) error($sformatf("%0d tshark differences", differences));
    if (tshark.compared == 0 && pcap.frames != 0 && tshark.skipped != pcap.frames)
      error("tshark compared no frame");
  endtask

  // Count the verdicts the block gives
  task verdict_monitor();
    forever begin
      @(negedge vif.clk);
      #1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (vif.verdict_valid[p] !== 1'b1) continue;
        verdicts_seen++;
        port_verdicts[p]++;
        last_reason[p] = int'(vif.verdict_reason[p]);
        last_sub[p] = int'(vif.verdict_sub_id[p]);
        reason_at[vif.cycle*NUM_PORTS+p] = last_reason[p];
        if (vif.verdict_reason[p] < NUM_REASONS) verdicts_by_reason[vif.verdict_reason[p]]++;
        if (vif.verdict_hit[p] === 1'b1)
          verdicts_by_sub[int'(vif.verdict_sub_id[p])][int'(vif.verdict_reason[p])]++;
      end

      // Tally the model's verdicts as soon as their tokens are processed
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (env.model.port_pending[p][i]) begin
          int id = env.model.port_pending[p][i];
          verdict_t verdict;
          if (predicted_counted.exists(id) || !env.model.verdicts.exists(id)) continue;
          verdict = env.model.verdicts[id];
          if (!verdict.resolved) continue;
          predicted_counted[id] = 1'b1;
          predicted_by_reason[verdict.reason]++;
          if (verdict.hit) predicted_by_sub[int'(verdict.sub_id)][verdict.reason]++;
        end
      end
    end
  endtask

  function int seen(int sub, int reason);
    if (!verdicts_by_sub.exists(sub) || !verdicts_by_sub[sub].exists(reason)) return 0;
    return verdicts_by_sub[sub][reason];
  endfunction

  function int predicted(int sub, int reason);
    if (!predicted_by_sub.exists(sub) || !predicted_by_sub[sub].exists(reason)) return 0;
    return predicted_by_sub[sub][reason];
  endfunction

  // A count of verdicts worked out from the specification, in the model and at the ports
  function void expect_seen(int sub, int reason, int least, int most, string text);
    if (predicted(sub, reason) < least || predicted(sub, reason) > most)
      error($sformatf(
            "%s: the model gives subscription %0d %0d %s verdicts, expected %0d to %0d",
            text,
            sub,
            predicted(
                sub, reason
            ),
            reason_name(
                reason
            ),
            least,
            most
            ));
    if (seen(sub, reason) < least || seen(sub, reason) > most)
      error($sformatf(
            "%s: subscription %0d got %0d %s verdicts, expected %0d to %0d",
            text,
            sub,
            seen(
                sub, reason
            ),
            reason_name(
                reason
            ),
            least,
            most
            ));
  endfunction

  // Timing helpers

  // Time of day in a future cycle, valid just after the inputs of this cycle were driven
  function longint unsigned tod_of(longint c);
    return env.ptp.tod_ns + (64'(env.ptp.fraction_ps) + 64'(c - vif.cycle) * 64'(env.ptp.ps_per_cycle)) / 64'd1000;
  endfunction

  task settle();
    @(negedge vif.clk);
    #1;
  endtask

  function int slot_of(longint c);
    return env.model.slot_of(c);
  endfunction

  // Sweeper decision cycles of a subscription
  function longint sweep_after(int sub, longint earliest);
    longint c_first = env.model.c_ready + SWEEP_DELAY + sub;
    if (earliest <= c_first) return c_first;
    return c_first + ((earliest - c_first + NUM_SUBS - 1) / NUM_SUBS) * NUM_SUBS;
  endfunction

  // S5 cycle of a frame with tlast at t0 on port p
  function longint frame_s5(int port, longint t0);
    return env.model.next_slot(t0 + TLAST_TO_S0, port) + S0_TO_S5;
  endfunction

  // First sweeper decision for sub at or after earliest whose cycle minus offset has the slot
  function longint visit_at_slot(int sub, longint earliest, int offset, int slot);
    longint c = sweep_after(sub, earliest);
    for (int k = 0; k < SLOT_PERIOD; k++) begin
      if (slot_of(c - offset) == slot) return c;
      c += NUM_SUBS;
    end
    error($sformatf("no sweeper decision for %0d has slot %0d at offset %0d", sub, slot, offset));
    return c;
  endfunction

  // The same with any port slot at the offset
  function longint visit_at_port_slot(int sub, longint earliest, int offset);
    longint c = sweep_after(sub, earliest);
    while (slot_of(c - offset) == HOST_SLOT) c += NUM_SUBS;
    return c;
  endfunction

  // Whether the sweeper decides for sub anywhere in a range of cycles
  function bit visit_within(int sub, longint first, longint last);
    return sweep_after(sub, first) <= last;
  endfunction

  // Frames on the taps

  // Queue a frame, spaced by the tap rule, and write it to the capture
  function dmp_tap_job send(int port, ied_octets_t octets, bit mac_error = 1'b0,
                            bit ber_clean = 1'b1, string text = "", longint earliest = 0);
    dmp_tap_job job = new(octets);
    longint start = vif.cycle + 1;
    int beats = job.beats();
    if (start < earliest) start = earliest;
    if (start < port_last_tlast[port] + 1) start = port_last_tlast[port] + 1;
    if (start + beats - 1 < port_last_tlast[port] + TAP_RULE_CYCLES)
      start = port_last_tlast[port] + TAP_RULE_CYCLES - beats + 1;
    job.start_cycle = start;
    if (mac_error) job.tuser_beat = $urandom_range(0, beats - 1);
    env.taps[port].queue_job(job);
    port_last_tlast[port] = start + beats - 1;
    pcap.add(octets, tod_of(start + beats - 1), mac_error, ber_clean, text);
    frames_sent++;
    return job;
  endfunction

  // Frame whose tlast lands exactly in the given cycle
  function dmp_tap_job send_at(int port, ied_octets_t octets, longint tlast, bit ber_clean = 1'b1,
                               string text = "");
    dmp_tap_job job = new(octets);
    job.start_cycle = tlast - job.beats() + 1;
    if (job.start_cycle <= vif.cycle)
      error($sformatf("port %0d frame for tlast %0d queued too late", port, tlast));
    if (tlast < port_last_tlast[port] + TAP_RULE_CYCLES || job.start_cycle <= port_last_tlast[port])
      error($sformatf("port %0d frame for tlast %0d breaks the tap rule", port, tlast));
    env.taps[port].queue_job(job);
    port_last_tlast[port] = tlast;
    pcap.add(octets, tod_of(tlast), 1'b0, ber_clean, text);
    frames_sent++;
    return job;
  endfunction

  // Planned frame with its tlast in a chosen cycle and the reason worked out by hand
  function void plan_frame(int port, dmp_ied_frame frame, longint tlast, int expected, string text);
    planned_frame_t plan;
    void'(send_at(port, frame.serialize(), tlast, frame.ber_clean(), text));
    plan.port = port;
    plan.t0 = tlast;
    plan.expected = expected;
    plan.text = text;
    plans.push_back(plan);
  endfunction

  // Planned frame whose S0 is the given cycle, which must be a slot of its port
  function void plan_s0(dmp_ied_frame frame, longint s0, int expected, string text);
    int port = slot_of(s0);
    if (port == HOST_SLOT) begin
      error($sformatf("%s: S0 %0d is the host slot", text, s0));
      return;
    end
    plan_frame(port, frame, s0 - TLAST_TO_S0, expected, text);
  endfunction

  // Check every planned frame, in the model after its S5 and at the port in its verdict cycle
  task check_plans();
    planned_frame_t order[$];
    longint last_verdict = 0;
    int predicted;
    planned_frame_t held;

    // Sort by S5
    order = plans;
    plans.delete();
    for (int i = 1; i < order.size(); i++) begin
      for (int j = i; j > 0; j--) begin
        if (frame_s5(order[j-1].port, order[j-1].t0) <= frame_s5(order[j].port, order[j].t0)) break;
        held = order[j];
        order[j] = order[j-1];
        order[j-1] = held;
      end
    end
    foreach (order[i]) begin
      env.wait_until(frame_s5(order[i].port, order[i].t0) + 1);
      predicted = model_reason(order[i].port, order[i].t0);
      expectations_checked++;
      note($sformatf(
           "%s: port %0d S5 %0d, %s",
           order[i].text,
           order[i].port,
           frame_s5(
               order[i].port, order[i].t0
           ),
           reason_name(
               predicted
           )
           ));
      if (predicted != order[i].expected)
        error($sformatf(
              "%s: the model predicts %s, expected %s",
              order[i].text,
              reason_name(
                  predicted
              ),
              reason_name(
                  order[i].expected
              )
              ));
      if (order[i].t0 + VERDICT_LATENCY > last_verdict)
        last_verdict = order[i].t0 + VERDICT_LATENCY;
    end
    env.wait_until(last_verdict + 2);
    foreach (order[i]) begin
      longint index = (order[i].t0 + VERDICT_LATENCY) * NUM_PORTS + order[i].port;
      if (!reason_at.exists(index))
        error($sformatf(
              "%s: no verdict on port %0d in cycle %0d",
              order[i].text,
              order[i].port,
              order[i].t0 + VERDICT_LATENCY
              ));
      else if (reason_at[index] != order[i].expected)
        error($sformatf(
              "%s: verdict %s, expected %s",
              order[i].text,
              reason_name(
                  reason_at[index]
              ),
              reason_name(
                  order[i].expected
              )
              ));
    end
  endtask

  function void send_frame(int port, dmp_ied_frame frame);
    ied_octets_t octets = frame.serialize();
    void'(send(port, octets, frame.mac_error, frame.ber_clean(), frame.note));
  endfunction

  function void send_emissions(ref dmp_ied_emission emissions[$]);
    foreach (emissions[i])
    void'(send(
        emissions[i].port,
        emissions[i].octets,
        emissions[i].mac_error,
        emissions[i].ber_clean,
        emissions[i].note
    ));
    emissions.delete();
  endfunction

  // Wait until a planned frame went out exactly as planned
  task check_tlast(dmp_tap_job job, longint tlast);
    while (!job.done) @(negedge vif.clk);
    if (job.tlast_cycle != tlast)
      error($sformatf("frame tlast at %0d, planned %0d", job.tlast_cycle, tlast));
  endtask

  // Publishers, polled on a fixed stride of cycles
  task run_publishers(dmp_ied_publisher publishers[$], longint cycles, int stride = 8);
    dmp_ied_emission emissions[$];
    longint stop = vif.cycle + cycles;
    while (vif.cycle < stop) begin
      foreach (publishers[i]) publishers[i].emit(env.ptp.tod_ns, emissions);
      send_emissions(emissions);
      repeat (stride) @(negedge vif.clk);
    end
  endtask

  // Send the frames still held back for reordering
  function void flush_publishers(dmp_ied_publisher publishers[$]);
    dmp_ied_emission emissions[$];
    foreach (publishers[i]) publishers[i].flush(emissions);
    send_emissions(emissions);
  endfunction

  // Expected outcomes worked out from the specification

  // The parser's reason for a frame must match the expectation
  function void expect_parse(ied_octets_t octets, bit mac_error, int expected, string text);
    byte unsigned  frame  [];
    frame_fields_t fields;
    frame = new[octets.size()];
    foreach (frame[i]) frame[i] = octets[i];
    fields = parse_frame(frame, mac_error);
    if (fields.reason != expected)
      error($sformatf(
            "%s: the model parses %s, expected %s",
            text,
            reason_name(
                fields.reason
            ),
            reason_name(
                expected
            )
            ));
  endfunction

  // Reason the model gives a frame once its token has been processed
  function int model_reason(int port, longint t0);
    foreach (env.model.port_pending[port][i]) begin
      int id = env.model.port_pending[port][i];
      if (env.model.verdicts.exists(id) && env.model.verdicts[id].t0 == t0) begin
        if (!env.model.verdicts[id].resolved) return -3;
        return env.model.verdicts[id].reason;
      end
    end
    return -2;
  endfunction

  // Send one frame alone and check the reason the model and the block give it
  task expect_verdict(int port, ied_octets_t octets, int expected, string text,
                      bit mac_error = 1'b0, bit ber_clean = 1'b1);
    int count;
    int predicted;
    dmp_tap_job job = send(port, octets, mac_error, ber_clean, text);
    last_job = job;
    while (!job.done) @(negedge vif.clk);
    count = port_verdicts[port];
    env.wait_until(job.tlast_cycle + TLAST_TO_S0 + SLOT_PERIOD + S0_TO_S5 + 1);
    #1;
    predicted = model_reason(port, job.tlast_cycle);
    expectations_checked++;
    if (predicted != expected)
      error($sformatf(
            "%s: the model predicts %s, expected %s",
            text,
            reason_name(
                predicted
            ),
            reason_name(
                expected
            )
            ));
    env.wait_until(job.tlast_cycle + VERDICT_LATENCY + 2);
    if (port_verdicts[port] != count + 1)
      error($sformatf(
            "%s: %0d verdicts on port %0d, expected one", text, port_verdicts[port] - count, port));
    else if (last_reason[port] != expected)
      error(
          $sformatf(
          "%s: verdict %s, expected %s", text, reason_name(last_reason[port]), reason_name(expected)
          ));
  endtask

  // Deadline in 256 ns units of a refresh at time T with a TAL in ms
  static function bit [45:0] deadline_of(longint unsigned timestamp, bit [31:0] tal_ms);
    longint unsigned sum = timestamp + 64'(tal_ms) * 64'd1_000_000;
    longint unsigned unit_count = sum / 64'd256;
    if (sum % 64'd256 != 0) unit_count++;
    return unit_count[45:0];
  endfunction

  // Compare the model's deadline after a refresh with the formula of the specification
  function void expect_deadline(int sub, dmp_tap_job job, bit [31:0] tal_ms);
    longint unsigned timestamp = env.model.tod_at(job.tlast_cycle);
    bit [45:0] expected = deadline_of(timestamp, tal_ms);
    if (!env.model.states[sub].armed || env.model.states[sub].deadline != expected)
      error($sformatf(
            "subscription %0d: the model holds deadline 0x%012h armed %0d, expected 0x%012h",
            sub,
            env.model.states[sub].deadline,
            env.model.states[sub].armed,
            expected
            ));
  endfunction

  // Stream of one test subscription
  function dmp_ied_frame make_stream(int index, bit vlan_tagged = 1'b0);
    dmp_ied_frame stream = new();
    stream.destination = 48'h010C_CD01_0200 | 48'(index);
    stream.source = 48'h0250_C201_0000 | 48'(index);
    stream.appid = 16'h2000 + 16'(index);
    stream.vlan_tagged = vlan_tagged;
    stream.vid = vlan_tagged ? 12'(index + 1) : 12'd0;
    stream.gocb_ref = $sformatf("IED%0dLD0/LLN0$GO$gcb1", index);
    stream.dat_set = $sformatf("IED%0dLD0/LLN0$ds1", index);
    stream.go_id = $sformatf("IED%0d_G1", index);
    return stream;
  endfunction

  // Frame of a stream with chosen counters and TAL
  function dmp_ied_frame counters(dmp_ied_frame stream, bit [31:0] st_num, bit [31:0] sq_num,
                                  bit [31:0] tal);
    dmp_ied_frame frame = stream.copy();
    frame.st_num = st_num;
    frame.sq_num = sq_num;
    frame.tal = tal;
    frame.time_ns = env.ptp.tod_ns;
    return frame;
  endfunction

  // Subscriptions

  static function key_t key_of(dmp_ied_frame frame);
    return make_key(frame.destination, frame.vlan_tagged ? frame.vid : 12'd0, frame.appid);
  endfunction

  task subscribe(dmp_ied_frame frame, int sub, bit [31:0] conf_rev, bit sim_mode = 1'b0,
                 bit sup_enable = 1'b1);
    env.add_subscription(key_of(frame), sub, conf_rev, sim_mode, sup_enable);
  endtask

  task config_write(int sub, bit [31:0] conf_rev, bit sim_mode, bit sup_enable, bit clear_state);
    env.host.config_write(sub, conf_rev, sim_mode, sup_enable, clear_state);
  endtask

  task state_read(int sub);
    env.host.state_read(sub);
  endtask

  task read_register(bit [11:0] offset, output bit [31:0] data);
    env.host.read(offset, data);
  endtask

  task write_register(bit [11:0] offset, bit [31:0] data, bit [3:0] strobe = 4'hF);
    env.host.write(offset, data, strobe);
  endtask

  // Host command whose S5 lands in the given cycle; the bus must be free
  task command_at(int opcode, bit clear_state, longint s5);
    longint s0 = s5 - S0_TO_S5;
    longint access = s0 - ACCESS_TO_S0;
    if (slot_of(s0) != HOST_SLOT) error($sformatf("cycle %0d is not a host slot", s0));
    if (vif.cycle >= access - 1) error($sformatf("command for S5 %0d planned too late", s5));
    env.wait_until(access - 1);
    env.host.write(REG_CMD, {23'h0, clear_state, 4'h0, 4'(opcode)});
    if (env.host.last_access != access)
      error($sformatf("CMD access at %0d, planned %0d", env.host.last_access, access));
  endtask

  task wait_command_done();
    bit [31:0] status;
    int polls = 0;
    do begin
      env.host.read(REG_CMD_STATUS, status);
      polls++;
    end while (status[0] && polls < 100);
  endtask

  // Queue reading

  task poll_queue(output bit got);
    bit [31:0] info;
    bit [31:0] low;
    bit [31:0] high;
    queue_read_t entry;
    env.host.read(REG_QUEUE_HEAD_INFO, info);
    got = info[31];
    if (got) begin
      env.host.read(REG_QUEUE_HEAD_TS_LO, low);
      env.host.read(REG_QUEUE_HEAD_TS_HI, high);
      entry.info = info;
      entry.timestamp = {high, low};
      entry.cycle = env.host.last_access;
      if (env.model.head_index < env.model.records.size())
        entry.expected = env.model.records[env.model.head_index];
      else entry.expected = '{default: 0};
      env.scoreboard.check_record(env.host.last_access, info, {high, low});
      measure_record(entry);
      records_read.push_back(entry);
      env.host.write(REG_QUEUE_POP, 32'h1);
    end
  endtask

  // Timestamp agreement, ordering and alarm lateness of one record
  function void measure_record(queue_read_t entry);
    longint unsigned deadline;
    if (entry.timestamp != entry.expected.timestamp) record_mismatches++;
    if (records_read.size() != 0 && entry.timestamp < last_record_ts &&
        !env.scoreboard.record_stepped_back)
      record_decreases++;
    last_record_ts = entry.timestamp;
    if (entry.info[16] != RECORD_ALARM || entry.expected.time_stepped) return;
    deadline = entry.expected.lapse_ns;
    alarms_measured++;
    if (entry.timestamp < deadline) alarm_early++;
    else if (entry.info[17] == SOURCE_SWEEPER && entry.timestamp - deadline > alarm_lateness_max_ns)
      alarm_lateness_max_ns = entry.timestamp - deadline;
  endfunction

  task reader_loop();
    bit got;
    forever begin
      if (reader_enabled && vif.rst_n) begin
        reader_busy = 1'b1;
        poll_queue(got);
        reader_busy = 1'b0;
        if (!got) repeat (reader_interval) @(negedge vif.clk);
      end else @(negedge vif.clk);
    end
  endtask

  // Read until the block and the model both hold nothing
  task drain_queue();
    bit got;
    bit was_enabled = reader_enabled;
    int empty_polls = 0;
    int guard = 0;
    reader_enabled = 1'b0;
    while (reader_busy) @(negedge vif.clk);
    if (!vif.rst_n || !vif.ready) return;
    while (empty_polls < 2 && guard < 64) begin
      poll_queue(got);
      if (got) begin
        empty_polls = 0;
        guard = 0;
      end else if (env.model.head_index >= env.model.records.size()) empty_polls++;
      else begin
        guard++;
        repeat (4) @(negedge vif.clk);
      end
    end
    reader_enabled = was_enabled;
  endtask

  // Pause the background reader
  task stall_reader();
    reader_enabled = 1'b0;
    while (reader_busy) @(negedge vif.clk);
  endtask

  // Records read so far of one subscription, type and source
  function int records_of(int sub, bit kind, bit source);
    int count = 0;
    foreach (records_read[i])
    if (records_read[i].info[9:0] == 10'(sub) && records_read[i].info[16] == kind &&
          records_read[i].info[17] == source)
      count++;
    return count;
  endfunction

  function int records_for(int sub);
    int count = 0;
    foreach (records_read[i]) if (records_read[i].info[9:0] == 10'(sub)) count++;
    return count;
  endfunction

  function int model_records_of(int sub, bit kind, bit source);
    int count = 0;
    foreach (env.model.records[i])
    if (env.model.records[i].sub_id == 10'(sub) && env.model.records[i].kind == kind &&
          env.model.records[i].source == source && !env.model.records[i].dropped)
      count++;
    return count;
  endfunction

  static function string record_text(bit kind, bit source);
    string text = (kind == RECORD_ALARM) ? "ALARM" : "CLEAR";
    if (source == SOURCE_SWEEPER) return {text, " records from the sweeper"};
    return {text, " records from frames"};
  endfunction

  // Expect a record count worked out from the specification, in the model and at the host
  function void expect_records(int sub, bit kind, bit source, int expected, string text);
    int count = records_of(sub, kind, source);
    int predicted = model_records_of(sub, kind, source);
    if (predicted != expected)
      error($sformatf(
            "%s: the model has %0d %s for subscription %0d, expected %0d",
            text,
            predicted,
            record_text(
                kind, source
            ),
            sub,
            expected
            ));
    if (count != expected)
      error($sformatf(
            "%s: %0d %s read for subscription %0d, expected %0d",
            text,
            count,
            record_text(
                kind, source
            ),
            sub,
            expected
            ));
  endfunction

  // Type and source of the records read for one subscription, in queue order
  function string record_order(int sub);
    string text = "";
    foreach (records_read[i]) begin
      if (records_read[i].info[9:0] != 10'(sub)) continue;
      text = {
        text,
        text == "" ? "" : " ",
        records_read[i].info[16] ? "CLEAR" : "ALARM",
        records_read[i].info[17] ? "/frame" : "/sweeper"
      };
    end
    return text == "" ? "none" : text;
  endfunction

  // STATE_READ with its results returned
  task read_state(int sub, output bit [31:0] st_num, output bit [31:0] sq_num,
                  output bit [2:0] flags, output bit [45:0] deadline);
    bit [31:0] data;
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, 32'(sub));
    env.host.run_command(OP_STATE_READ);
    env.host.read(REG_RESULT_STNUM, st_num);
    env.host.read(REG_RESULT_SQNUM, sq_num);
    env.host.read(REG_RESULT_STATE_FLAGS, data);
    flags = data[2:0];
    env.host.read(REG_RESULT_DEADLINE_LO, data);
    deadline[31:0] = data;
    env.host.read(REG_RESULT_DEADLINE_HI, data);
    deadline[45:32] = data[13:0];
    env.host.release_command();
  endtask

  // Expect the state flags worked out from the specification
  task expect_flags(int sub, bit [2:0] expected, string text);
    bit [31:0] st_num;
    bit [31:0] sq_num;
    bit [ 2:0] flags;
    bit [45:0] deadline;
    read_state(sub, st_num, sq_num, flags, deadline);
    if (flags != expected)
      error($sformatf(
            "%s: subscription %0d state flags %03b (alarm, armed, valid), expected %03b",
            text,
            sub,
            flags,
            expected
            ));
  endtask

  // Wait with the taps idle and every verdict given
  task quiesce(int extra = 0);
    env.wait_verdicts();
    env.wait_cycles(extra);
  endtask

  // Model's view of a subscription
  function sub_state_t model_state(int sub);
    return env.model.states[sub];
  endfunction
endclass
