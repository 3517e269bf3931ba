// Cases from the design review

class corner_review extends dmp_corner_test;
  localparam longint unsigned HALF_RANGE_NS = 64'd1 << 53;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // First sweeper visit of sub at or after earliest whose cycle minus offset is a slot in use
  function longint visit_with_slot(int sub, longint earliest, int offset, bit host);
    longint c = sweep_after(sub, earliest);
    for (int k = 0; k < 9; k++) begin
      if (host ? slot_of(c - offset) == HOST_SLOT : slot_of(c - offset) != HOST_SLOT) return c;
      c += NUM_SUBS;
    end
    error($sformatf("no sweeper visit of %0d fits offset %0d", sub, offset));
    return c;
  endfunction

  // Send a frame whose tlast falls near a cycle, ahead of it by its length
  task send_near(int port, dmp_ied_frame frame, longint tlast);
    ied_octets_t octets = frame.serialize();
    env.wait_until(tlast - (octets.size() + 1) / 2 - 2);
    void'(send_at(port, octets, tlast));
  endtask

  // A state reset whose S5 is offset cycles before the sweeper raises a lapsed subscription
  task reset_race(int offset);
    int sub = 400 + offset + 1;
    dmp_ied_frame stream = make_stream(200 + offset + 1);
    longint c;
    string text = $sformatf("state reset %0d cycles before the sweeper decision", offset);
    subscribe(stream, sub, 32'd1);
    stall_reader();
    c = visit_with_slot(sub, vif.cycle + 1400, offset + S0_TO_S5, 1'b1);

    // Arm with TAL 0 well before the visit, then reset in the race window
    send_near(0, counters(stream, 32'd1, 32'd1, 32'd0), c - 800);
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, 32'(sub));
    command_at(OP_STATE_RESET, 1'b0, c - offset);
    wait_command_done();
    env.host.release_command();
    env.wait_until(c + 8);
    if (env.model.states[sub].state_valid || env.model.states[sub].armed || env.model.states[sub].alarm)
      error({text, ": the model keeps state after the reset"});
    state_read(sub);

    // The next frame starts over and clears nothing
    expect_verdict(1, counters(stream, 32'd1, 32'd2, 32'd1000).serialize(), REASON_INITIAL, text);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, offset <= 0 ? 1 : 0, text);
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, 0, text);
    reader_enabled = 1'b1;
  endtask

  // A late frame whose S5 is offset cycles before the sweeper decision
  task late_frame(int offset);
    int sub = 420 + offset + 2;
    dmp_ied_frame stream = make_stream(220 + offset + 2);
    longint c;
    int port;
    int expected;
    string text = $sformatf("late frame %0d cycles before the sweeper decision", offset);
    subscribe(stream, sub, 32'd1);
    c = visit_with_slot(sub, vif.cycle + 1400, offset + S0_TO_S5, 1'b0);
    port = slot_of(c - offset - S0_TO_S5);

    send_near((port + 4) % NUM_PORTS, counters(stream, 32'd1, 32'd1, 32'd0), c - 600);
    send_near(port, counters(stream, 32'd1, 32'd2, 32'd1000), c - offset - S0_TO_S5 - TLAST_TO_S0);
    env.wait_until(c - offset + 1);
    #1;
    expected = offset <= 0 ? REASON_INITIAL : REASON_RETRANSMISSION;
    if (model_reason(port, c - offset - S0_TO_S5 - TLAST_TO_S0) != expected)
      error($sformatf(
            "%s: the model classifies %s, expected %s",
            text,
            reason_name(
                model_reason(port, c - offset - S0_TO_S5 - TLAST_TO_S0)
            ),
            reason_name(
                expected
            )
            ));
    quiesce(8);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, offset <= 0 ? 1 : 0, text);
    expect_records(sub, RECORD_ALARM, SOURCE_FRAME, offset <= 0 ? 0 : 1, text);
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, 1, text);
    state_read(sub);
  endtask

  // Two ports, the deadline between the timestamps, the later frame in the earlier slot
  task two_ports(int count);
    int subs[$];
    dmp_ied_frame streams[$];
    longint t0_late;
    longint t0_early;
    longint unsigned deadline_ns;
    int port_late;
    int port_early;
    int offsets[8] = '{0, 6, 12, 19, 25, 31, 37, 44};
    for (int k = 0; k < count; k++) begin
      streams.push_back(make_stream(230 + k));
      subs.push_back(430 + k);
      subscribe(streams[k], subs[k], 32'd1);
    end

    // Arm every stream with TAL 1 ms, 1,500 cycles apart
    for (int k = 0; k < count; k++) begin
      send_frame(k % NUM_PORTS, counters(streams[k], 32'd1, 32'd1, 32'd1));
      env.wait_cycles(1500);
    end
    for (int k = 0; k < count; k++) begin
      string text = $sformatf("two ports, later frame %0d ns past the deadline", offsets[k]);
      deadline_ns = 64'(env.model.states[subs[k]].deadline) << 8;
      deadline_ns |= env.ptp.tod_ns & ~((64'd1 << 54) - 1);

      // Pick tlast cycles around the deadline whose slots put the later frame first
      settle();
      t0_late = vif.cycle + 1;
      while (tod_of(t0_late) < deadline_ns + 64'(offsets[k])) t0_late++;
      while (slot_of(
          t0_late + TLAST_TO_S0
      ) == HOST_SLOT || slot_of(
          t0_late + TLAST_TO_S0 + 1
      ) == HOST_SLOT)
      t0_late++;
      t0_early = t0_late - 1;
      while (tod_of(t0_early) >= deadline_ns) t0_early--;
      if (t0_late - t0_early > 6)
        error($sformatf("%s: tlasts %0d cycles apart", text, t0_late - t0_early));
      port_late  = slot_of(t0_late + TLAST_TO_S0);
      port_early = slot_of(t0_late + TLAST_TO_S0 + 1);
      if (t0_early - 200 <= vif.cycle) error({text, ": planned too late"});
      fork
        send_near(port_early, counters(streams[k], 32'd1, 32'd2, 32'd1000), t0_early);
        send_near(port_late, counters(streams[k], 32'd1, 32'd3, 32'd1000), t0_late);
      join
      quiesce(4);
      if (frame_s5(port_late, t0_late) >= frame_s5(port_early, t0_early))
        error({text, ": the later frame was not processed first"});
      expect_seen(subs[k], REASON_STALE, 1, 1, text);
      expect_seen(subs[k], REASON_RETRANSMISSION, 1, 1, text);
      drain_queue();
      if (records_for(subs[k]) != 0 || model_records_for(subs[k]) != 0)
        error($sformatf("%s: %0d records, expected none", text, records_for(subs[k])));
    end
  endtask

  function int model_records_for(int sub);
    return model_records_of(sub, RECORD_ALARM, SOURCE_SWEEPER) + model_records_of(
        sub, RECORD_ALARM, SOURCE_FRAME) + model_records_of(sub, RECORD_CLEAR, SOURCE_FRAME);
  endfunction

  // Two streams on one key; a config write with the clear option switches between them
  task mode_change(int sub, bit by_simulation);
    dmp_ied_frame live = make_stream(240 + sub - 440);
    dmp_ied_frame other;
    dmp_ied_publisher publishers[$];
    dmp_ied_publisher publisher;
    int reject = by_simulation ? REASON_SIMULATION : REASON_CONFREV;
    string text = by_simulation ? "simulation mode change" : "confRev change";
    live.has_simulation = 1'b1;
    live.tal = 32'd1;
    other = live.copy();
    other.source = live.source + 48'd1;
    if (by_simulation) other.simulation = 1'b1;
    else other.conf_rev = 32'd2;
    subscribe(live, sub, 32'd1);
    publisher = new("live", 2, live);
    publishers.push_back(publisher);
    publisher = new("other", 5, other);
    publishers.push_back(publisher);
    foreach (publishers[i]) begin
      publishers[i].first_interval_ns = 64'd10_000;
      publishers[i].heartbeat_ns = 64'd40_000;
      publishers[i].start(env.ptp.tod_ns + 64'(i) * 64'd3_000, 32'(10 * i + 1));
    end
    run_publishers(publishers, 3000, 4);
    fork
      run_publishers(publishers, 6000, 4);
      begin
        env.wait_cycles(1500);
        config_write(sub, by_simulation ? 32'd1 : 32'd2, by_simulation, 1'b1, 1'b1);
      end
    join
    quiesce();
    expect_seen(sub, REASON_INITIAL, 2, 2, text);
    if (predicted(sub, reject) == 0 || seen(sub, reject) == 0)
      error($sformatf(
            "%s: %0d %s verdicts, %0d in the model",
            text,
            seen(
                sub, reject
            ),
            reason_name(
                reject
            ),
            predicted(
                sub, reject
            )
            ));
    state_read(sub);
  endtask

  // Supervision disabled near the deadline, with and without the clear option
  task supervision_change();
    int sub = 442;
    dmp_ied_frame stream = make_stream(242);
    dmp_ied_publisher publishers[$];
    dmp_ied_publisher publisher;
    stream.tal = 32'd1;
    subscribe(stream, sub, 32'd1);
    publisher = new("supervised", 6, stream);
    publisher.first_interval_ns = 64'd20_000;
    publisher.heartbeat_ns = 64'd100_000;
    publishers.push_back(publisher);
    publisher.start(env.ptp.tod_ns);
    run_publishers(publishers, 4000);

    // Silent, then disabled with the clear option 20 us before the deadline
    publisher.stop();
    quiesce();
    while (env.ptp.tod_ns + 64'd20_000 < env.model.states[sub].lapse_ns) @(negedge vif.clk);
    config_write(sub, 32'd1, 1'b0, 1'b0, 1'b1);
    env.wait_cycles(2 * NUM_SUBS + 1000);
    publisher.restart(env.ptp.tod_ns);
    run_publishers(publishers, 4000);
    quiesce();
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 0, "supervision cleared before the deadline");
    expect_seen(sub, REASON_INITIAL, 2, 2, "supervision cleared before the deadline");

    // Enabled again, then disabled without the clear option: the stored enable raises ALARM
    config_write(sub, 32'd1, 1'b0, 1'b1, 1'b1);
    run_publishers(publishers, 4000);
    publisher.stop();
    quiesce();
    while (env.ptp.tod_ns + 64'd20_000 < env.model.states[sub].lapse_ns) @(negedge vif.clk);
    config_write(sub, 32'd1, 1'b0, 1'b0, 1'b0);
    env.wait_cycles(2 * NUM_SUBS + 1000);
    publisher.restart(env.ptp.tod_ns);
    run_publishers(publishers, 4000);
    quiesce();
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 1, "supervision disabled without clear");
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, 0, "supervision disabled without clear");
    state_read(sub);
  endtask

  // A restarted publisher with supervision disabled comes back after its TAL lapses
  task restart_unsupervised();
    int sub = 443;
    dmp_ied_frame stream = make_stream(243, 1'b1);
    dmp_ied_publisher publishers[$];
    dmp_ied_publisher publisher;
    stream.tal = 32'd1;
    subscribe(stream, sub, 32'd1, 1'b0, 1'b0);
    publisher = new("unsupervised", 7, stream);
    publisher.first_interval_ns = 64'd20_000;
    publisher.heartbeat_ns = 64'd100_000;
    publishers.push_back(publisher);
    publisher.start(env.ptp.tod_ns);
    run_publishers(publishers, 3000);
    publisher.state_change(env.ptp.tod_ns);
    run_publishers(publishers, 3000);
    publisher.state_change(env.ptp.tod_ns);
    run_publishers(publishers, 3000);
    publisher.restart(env.ptp.tod_ns);
    run_publishers(publishers, 100_000);
    quiesce();
    drain_queue();
    expect_seen(sub, REASON_STALE, 1, 1000, "restart with supervision disabled");
    expect_seen(sub, REASON_INITIAL, 2, 2, "restart with supervision disabled");
    if (records_for(sub) != 0 || model_records_for(sub) != 0)
      error($sformatf("restart with supervision disabled: %0d records", records_for(sub)));
    state_read(sub);
  endtask

  // A lapsed stream comes back after a time step; the flag must clear
  task time_step(int sub, longint delta_ns, bit lapse_first, string text);
    dmp_ied_frame stream = make_stream(sub - 200);
    longint cycle;
    subscribe(stream, sub, 32'd1);
    expect_verdict(3, counters(stream, 32'd1, 32'd1, lapse_first ? 32'd0 : 32'd1000).serialize(),
                   REASON_INITIAL, text);
    if (lapse_first) begin
      env.wait_until(sweep_after(sub, vif.cycle + 100) + 8);
      if (!env.model.states[sub].alarm) error({text, ": the model raised no alarm"});
    end
    settle();
    cycle = vif.cycle + 2;
    env.ptp.add_step(cycle, delta_ns);
    env.wait_until(cycle + NUM_SUBS + 8);
    expect_verdict(4, counters(stream, 32'd1, 32'd2, 32'd1000).serialize(),
                   lapse_first ? REASON_INITIAL : REASON_RETRANSMISSION, text);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, lapse_first ? 1 : 0, text);
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, lapse_first ? 1 : 0, text);
    expect_records(sub, RECORD_ALARM, SOURCE_FRAME, 0, text);
    state_read(sub);
    if (env.model.states[sub].alarm) error({text, ": the model keeps the alarm flag"});
  endtask

  task body();
    reader_enabled = 1'b1;
    for (int offset = -1; offset <= 4; offset++) reset_race(offset);
    note("state reset races done");
    for (int offset = -2; offset <= 5; offset++) late_frame(offset);
    note("late frames at the sweeper visit done");
    two_ports(8);
    note("two-port deadline cases done");
    mode_change(440, 1'b1);
    mode_change(441, 1'b0);
    note("mode changes done");
    supervision_change();
    note("supervision enable changes done");
    restart_unsupervised();
    note("unsupervised restart done");
    time_step(450, longint'(HALF_RANGE_NS + 64'd500_000_000), 1'b1, "silent past the half range");
    time_step(451, longint'(HALF_RANGE_NS + 64'd2_000_000_000), 1'b0,
              "armed stream stepped past the half range");
    time_step(452, -64'sd10_000_000, 1'b1, "backward time step after the alarm");
    time_step(453, -64'sd10_000_000, 1'b0, "backward time step while armed");
    note("time steps done");
    quiesce();
  endtask
endclass
