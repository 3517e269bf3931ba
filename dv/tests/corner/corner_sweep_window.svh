// Sweeper and state stage meetings at the edges of the cancel window

class corner_sweep_window extends dmp_corner_test;
  localparam bit [31:0] LONG_TAL = 32'd60000;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // Arm a subscription with TAL 0 long before the decision c, so it has lapsed by then
  task arm_for(int sub, dmp_ied_frame stream, longint c, string text);
    subscribe(stream, sub, 32'd1);
    plan_frame(2, counters(stream, 32'd1, 32'd1, 32'd0), c - 800, REASON_INITIAL, {
               text, ", arming frame"});
  endtask

  // A late refresh at S5 four or five cycles before the sweeper decides. The
  // sweeper must decide on the new deadline, so only the frame's records follow.
  task refresh_before(int offset);
    int sub = 700 + offset;
    dmp_ied_frame stream = make_stream(70 + offset);
    longint c = visit_at_port_slot(sub, vif.cycle + 1400, offset + S0_TO_S5);
    string text = $sformatf("late refresh %0d cycles before the sweeper decision", offset);
    arm_for(sub, stream, c, text);
    plan_s0(counters(stream, 32'd1, 32'd2, LONG_TAL), c - offset - S0_TO_S5, REASON_RETRANSMISSION,
            text);
    check_plans();
    env.wait_until(c + 8);
    drain_queue();
    if (record_order(sub) != "ALARM/frame CLEAR/frame")
      error($sformatf("%s: records %s, expected ALARM/frame CLEAR/frame", text, record_order(sub)));
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 0, text);
    expect_flags(sub, 3'b011, text);
  endtask

  // A state reset at S5 four or five cycles before the sweeper decides
  task reset_before(int offset);
    int sub = 720 + offset;
    dmp_ied_frame stream = make_stream(72 + offset);
    longint c = visit_at_slot(sub, vif.cycle + 1400, offset + S0_TO_S5, HOST_SLOT);
    string text = $sformatf("state reset %0d cycles before the sweeper decision", offset);
    arm_for(sub, stream, c, text);
    check_plans();
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, 32'(sub));
    command_at(OP_STATE_RESET, 1'b0, c - offset);
    wait_command_done();
    env.host.release_command();
    env.wait_until(c + 8);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 0, text);
    expect_flags(sub, 3'b000, text);
  endtask

  // A refresh at S5 one to three cycles after the sweeper ALARM, which the
  // flag flops take only three cycles after the decision
  task refresh_after(int offset);
    int sub = 740 + offset;
    dmp_ied_frame stream = make_stream(74 + offset);
    longint c = visit_at_port_slot(sub, vif.cycle + 1400, S0_TO_S5 - offset);
    string text = $sformatf("refresh %0d cycles after the sweeper ALARM", offset);
    arm_for(sub, stream, c, text);
    plan_s0(counters(stream, 32'd1, 32'd2, LONG_TAL), c + offset - S0_TO_S5, REASON_INITIAL, text);
    check_plans();
    env.wait_until(c + 8);
    drain_queue();
    if (record_order(sub) != "ALARM/sweeper CLEAR/frame")
      error($sformatf("%s: records %s, expected ALARM/sweeper CLEAR/frame", text, record_order(sub)
            ));
    expect_flags(sub, 3'b011, text);
  endtask

  // Whether both cycles are port slots
  function bit port_slots(longint first, longint second);
    return slot_of(first) != HOST_SLOT && slot_of(second) != HOST_SLOT;
  endfunction

  // A late refresh at S5 offset cycles before the sweeper decision cancels it,
  // and a retransmission at S5 one cycle after the decision must not see an
  // ALARM. With offset 3 the canceller is four cycles ahead of the second
  // frame, outside the window in which the state stage ignores the flag.
  task refresh_around(int offset);
    int sub = 760 + offset;
    dmp_ied_frame stream = make_stream(76 + offset);
    longint c = sweep_after(sub, vif.cycle + 1400);
    string text = $sformatf(
        "refreshes %0d cycles before and one cycle after the sweeper decision", offset
    );
    while (!port_slots(c - offset - S0_TO_S5, c + 1 - S0_TO_S5)) c += NUM_SUBS;
    arm_for(sub, stream, c, text);
    plan_s0(counters(stream, 32'd1, 32'd2, LONG_TAL), c - offset - S0_TO_S5, REASON_RETRANSMISSION,
            {text, ", first frame"});
    plan_s0(counters(stream, 32'd1, 32'd3, LONG_TAL), c + 1 - S0_TO_S5, REASON_RETRANSMISSION, {
            text, ", second frame"});
    check_plans();
    env.wait_until(c + 8);
    drain_queue();
    if (record_order(sub) != "ALARM/frame CLEAR/frame")
      error($sformatf("%s: records %s, expected ALARM/frame CLEAR/frame", text, record_order(sub)));
    expect_flags(sub, 3'b011, text);
  endtask

  task body();
    reader_enabled = 1'b1;
    for (int offset = 4; offset <= 5; offset++) begin
      refresh_before(offset);
      reset_before(offset);
    end
    note("refreshes and resets four and five cycles before the sweeper decision done");
    for (int offset = 1; offset <= 3; offset++) refresh_after(offset);
    note("refreshes one to three cycles after the sweeper ALARM done");
    for (int offset = 1; offset <= 3; offset++) refresh_around(offset);
    note("refreshes around a cancelled sweeper decision done");
    quiesce();
  endtask
endclass
