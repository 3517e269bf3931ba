// TAL at 0 and at its maximum

class corner_tal_limits extends dmp_corner_test;
  localparam bit [31:0] TAL_MAX = 32'hFFFF_FFFF;
  localparam longint TAL_MAX_NS = 64'd4_294_967_295_000_000;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // Wait for the sweeper to visit a subscription after its deadline has lapsed
  task wait_for_lapse(int sub);
    bit [45:0] deadline = env.model.states[sub].deadline;
    int guard = 0;
    while (!units_at_least(
        now_units(env.ptp.tod_ns), deadline + 46'd2
    ) && guard < 100000) begin
      @(negedge vif.clk);
      guard++;
    end
    env.wait_until(sweep_after(sub, vif.cycle + 1) + 8);
  endtask

  // Step the time of day so that it reads target_ns two cycles from now
  task step_to(longint unsigned target_ns);
    longint cycle;
    settle();
    cycle = vif.cycle + 2;
    env.ptp.add_step(cycle, longint'(target_ns - tod_of(cycle)));
    env.wait_until(cycle + 2);
    note($sformatf("time stepped to 0x%016h", env.model.tod_at(cycle)));
  endtask

  task state_reset(int sub);
    env.host.state_reset(sub);
  endtask

  // A TAL-0 stream lapses at once, a late refresh gives ALARM and CLEAR itself
  task tal_zero();
    dmp_ied_frame stream = make_stream(40);
    dmp_ied_frame frame;
    subscribe(stream, 140, 32'd1);

    frame = counters(stream, 32'd1, 32'd1, 32'd0);
    expect_verdict(0, frame.serialize(), REASON_INITIAL, "TAL 0, one octet");
    expect_deadline(140, last_job, 32'd0);
    state_read(140);
    wait_for_lapse(140);
    drain_queue();
    expect_records(140, RECORD_ALARM, SOURCE_SWEEPER, 1, "TAL 0 lapse");

    frame = counters(stream, 32'd1, 32'd2, 32'd0);
    frame.integer_width[TAG_TAL] = 5;
    expect_verdict(1, frame.serialize(), REASON_INITIAL, "TAL 0, five octets, after the alarm");
    expect_deadline(140, last_job, 32'd0);
    frame = counters(stream, 32'd1, 32'd3, 32'd0);
    frame.integer_width[TAG_TAL] = 2;
    expect_verdict(2, frame.serialize(), REASON_RETRANSMISSION, "TAL 0, two octets, late");
    expect_deadline(140, last_job, 32'd0);
    state_read(140);
    drain_queue();
    expect_records(140, RECORD_CLEAR, SOURCE_FRAME, 2, "TAL 0 refreshes");
    expect_records(140, RECORD_ALARM, SOURCE_FRAME, 1, "TAL 0 late refresh");
    wait_for_lapse(140);
    drain_queue();
    expect_records(140, RECORD_ALARM, SOURCE_SWEEPER, 2, "TAL 0 second lapse");
    state_reset(140);
    note("TAL 0 done");
  endtask

  // The maximum TAL, reached with a time step
  task tal_max(int sub, string text);
    dmp_ied_frame stream = make_stream(sub - 100, 1'b1);
    dmp_ied_frame frame;
    longint unsigned first_ns;
    subscribe(stream, sub, 32'd1);

    frame = counters(stream, 32'd7, 32'd1, TAL_MAX);
    expect_verdict(3, frame.serialize(), REASON_INITIAL, {text, ", first frame"});
    expect_deadline(sub, last_job, TAL_MAX);
    first_ns = env.model.tod_at(last_job.tlast_cycle);
    state_read(sub);
    env.wait_cycles(NUM_SUBS + 100);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 0, {text, ", before the step"});

    // Step to 30 us before the lapse
    step_to(first_ns + TAL_MAX_NS - 64'd30_000);
    env.wait_cycles(NUM_SUBS);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 0, {text, ", just before the lapse"});
    wait_for_lapse(sub);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 1, {text, ", after the lapse"});

    frame = counters(stream, 32'd7, 32'd2, TAL_MAX);
    expect_verdict(4, frame.serialize(), REASON_INITIAL, {text, ", after the alarm"});
    expect_deadline(sub, last_job, TAL_MAX);
    state_read(sub);
    drain_queue();
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, 1, {text, ", refresh after the alarm"});
    state_reset(sub);
    note({text, " done"});
  endtask

  task body();
    reader_enabled = 1'b1;
    tal_zero();
    tal_max(141, "TAL maximum");

    // Close to 2^64 ns, so that T + TAL wraps
    step_to(64'd0 - 64'd2_000_000_000_000_000);
    tal_max(142, "TAL maximum across 2^64");
    quiesce();
  endtask
endclass
