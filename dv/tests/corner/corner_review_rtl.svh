// State reads and deadlines at their hazard edges

class corner_review_rtl extends dmp_corner_test;
  localparam bit [31:0] LONG_TAL = 32'd60000;
  localparam longint unsigned WRAP_NS = 64'd1 << 54;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // Step the time of day so that it reads target_ns two cycles from now
  task step_to(longint unsigned target_ns);
    longint cycle;
    settle();
    cycle = vif.cycle + 2;
    env.ptp.add_step(cycle, longint'(target_ns - tod_of(cycle)));
    env.wait_until(cycle + 2);
    note($sformatf("time stepped to 0x%016h", env.model.tod_at(cycle)));
  endtask

  // Check the flags of a STATE_READ against the expectation
  task check_flags(int sub, bit [2:0] flags, bit [2:0] expected, string text);
    if (flags != expected)
      error($sformatf(
            "%s: subscription %0d state flags %03b (alarm, armed, valid), expected %03b",
            text,
            sub,
            flags,
            expected
            ));
  endtask

  // A STATE_READ whose S5 is offset cycles before the sweeper ALARM of a lapsed
  // subscription. The sweeper acts before the token at S5 in its own cycle, so the
  // read shows the flag from offset 0 on.
  task read_at_alarm(int offset);
    int sub = 800 + offset + 2;
    dmp_ied_frame stream = make_stream(80 + offset + 2);
    longint c = visit_at_slot(sub, vif.cycle + 1400, offset + S0_TO_S5, HOST_SLOT);
    string text = $sformatf("state read %0d cycles before the sweeper ALARM", offset);
    bit [31:0] data;
    bit [2:0] expected = offset > 0 ? 3'b011 : 3'b111;
    subscribe(stream, sub, 32'd1);
    plan_frame(2, counters(stream, 32'd1, 32'd1, 32'd0), c - 800, REASON_INITIAL, {
               text, ", arming frame"});
    check_plans();
    stall_reader();
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, 32'(sub));
    command_at(OP_STATE_READ, 1'b0, c - offset);
    wait_command_done();
    env.host.read(REG_RESULT_STATE_FLAGS, data);
    env.host.release_command();
    reader_enabled = 1'b1;
    check_flags(sub, data[2:0], expected, text);
    env.wait_until(c + 8);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 1, text);
    expect_flags(sub, 3'b111, {text, ", read again"});
  endtask

  // Supervision across the wrap of now(c) at 2^54 ns. A deadline armed before the
  // wrap and lying after it must not lapse early, and one lying before it must
  // make a frame after the wrap late.
  task deadline_wrap();
    int sub_early;
    int sub_late = 870;
    dmp_ied_frame stream_early;
    dmp_ied_frame stream_late = make_stream(97);
    longint unsigned wrap_ns = ((env.ptp.tod_ns >> 54) + 1) << 54;
    longint t1;
    longint t2;
    longint s5_second;
    string text = "deadline across the 2^54 ns wrap";

    // Arm a stream with TAL 1 ms 400 us before the wrap
    subscribe(stream_late, sub_late, 32'd1);
    step_to(wrap_ns - 64'd400_000);
    expect_verdict(4, counters(stream_late, 32'd1, 32'd1, 32'd1).serialize(), REASON_INITIAL, {
                   text, ", arming frame with TAL 1 ms"});
    expect_deadline(sub_late, last_job, 32'd1);

    // Plan a TAL-0 frame 2 us before the wrap and a refresh 1 us after it, on a
    // subscription whose sweeper visits fall outside the pair
    t1 = vif.cycle + longint'((wrap_ns - 64'd2_000 - tod_of(vif.cycle)) * 64'd1000 / 64'd12500);
    while (slot_of(t1 + TLAST_TO_S0) != 1) t1++;
    t2 = t1 + 240;
    while (slot_of(t2 + TLAST_TO_S0) != 5) t2++;
    s5_second = frame_s5(5, t2);
    for (int extra = 100; extra < 400; extra++) begin
      sub_early = int'((s5_second + extra - env.model.c_ready - SWEEP_DELAY) % NUM_SUBS);
      if (!(sub_early inside {[800 : 804], sub_late})) break;
    end
    stream_early = make_stream(96);
    subscribe(stream_early, sub_early, 32'd1);
    if (visit_within(sub_early, frame_s5(1, t1) - 8, s5_second + 8))
      error({text, ": a sweeper visit falls between the planned frames"});
    if (longint'(tod_of(t1) - wrap_ns) >= 0 || longint'(tod_of(t2) - wrap_ns) < 0)
      error($sformatf("%s: frames planned at 0x%016h and 0x%016h", text, tod_of(t1), tod_of(t2)));
    plan_frame(1, counters(stream_early, 32'd1, 32'd1, 32'd0), t1, REASON_INITIAL, {
               text, ", TAL-0 frame before the wrap"});
    plan_frame(5, counters(stream_early, 32'd1, 32'd2, LONG_TAL), t2, REASON_RETRANSMISSION, {
               text, ", late refresh after the wrap"});
    check_plans();
    env.wait_until(s5_second + 8);
    drain_queue();
    if (record_order(sub_early) != "ALARM/frame CLEAR/frame")
      error($sformatf(
            "%s: records %s, expected ALARM/frame CLEAR/frame", text, record_order(sub_early)));
    expect_flags(sub_early, 3'b011, {text, ", late refresh"});

    // The TAL-1 ms stream must stay quiet until its deadline has passed the grace
    while (longint'(tod_of(vif.cycle) - wrap_ns) < 64'sd560_000) @(negedge vif.clk);
    drain_queue();
    expect_records(sub_late, RECORD_ALARM, SOURCE_SWEEPER, 0, {text, ", before the lapse"});
    expect_flags(sub_late, 3'b011, {text, ", before the lapse"});
    while (longint'(tod_of(vif.cycle) - wrap_ns) < 64'sd620_000) @(negedge vif.clk);
    drain_queue();
    expect_records(sub_late, RECORD_ALARM, SOURCE_SWEEPER, 1, {text, ", after the lapse"});
    expect_flags(sub_late, 3'b111, {text, ", after the lapse"});
    expect_verdict(4, counters(stream_late, 32'd1, 32'd2, LONG_TAL).serialize(), REASON_INITIAL, {
                   text, ", refresh after the ALARM"});
    drain_queue();
    expect_records(sub_late, RECORD_CLEAR, SOURCE_FRAME, 1, {text, ", refresh after the ALARM"});
  endtask

  task body();
    // Let the model take the ready cycle before any slot or sweeper arithmetic
    env.wait_cycles(4);
    if (env.model.c_ready == 0) error("the model has not seen ready");
    reader_enabled = 1'b1;
    for (int offset = -2; offset <= 2; offset++) read_at_alarm(offset);
    note("state reads around the sweeper ALARM done");
    deadline_wrap();
    note("deadlines across the 2^54 ns wrap done");
    quiesce();
  endtask
endclass
