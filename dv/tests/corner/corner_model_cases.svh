// Cases from the model-checking counterexamples

class corner_model_cases extends dmp_corner_test;
  localparam bit [31:0] LONG_TAL = 32'd60000;
  string cases;

  function new(dmp_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("CASES=%s", cases)) cases = "all";
  endfunction

  function bit selected(string group);
    return cases == "all" || cases == group;
  endfunction

  // Two frames of one subscription with S0 a chosen distance apart
  task forwarding_pair(int sub, dmp_ied_frame stream, int first_port, int distance, int kind,
                       ref bit [31:0] st_num);
    longint s0;
    int second_port = (first_port + distance) % SLOT_PERIOD;
    string text;
    settle();
    s0   = env.model.next_slot(vif.cycle + 120, first_port);
    text = $sformatf("S0 %0d apart on ports %0d and %0d", distance, first_port, second_port);
    case (kind)
      0: begin
        plan_s0(counters(stream, st_num + 1, 0, LONG_TAL), s0, REASON_NEW_EVENT, {
                text, ", first of two events"});
        plan_s0(counters(stream, st_num + 2, 0, LONG_TAL), s0 + distance, REASON_NEW_EVENT, {
                text, ", second of two events"});
        st_num += 2;
      end
      1: begin
        plan_s0(counters(stream, st_num + 1, 0, LONG_TAL), s0, REASON_NEW_EVENT, {text, ", event"});
        plan_s0(counters(stream, st_num + 1, 1, LONG_TAL), s0 + distance, REASON_RETRANSMISSION, {
                text, ", retransmission after the event"});
        st_num += 1;
      end
      default: begin
        plan_s0(counters(stream, st_num - 1, 7, LONG_TAL), s0, REASON_STALE, {text, ", stale frame"
                });
        plan_s0(counters(stream, st_num + 1, 0, LONG_TAL), s0 + distance, REASON_NEW_EVENT, {
                text, ", event after the stale frame"});
        st_num += 1;
      end
    endcase
    check_plans();
  endtask

  // S0 1 to 4 cycles apart, inside the slot run and across the host slot
  task forwarding();
    int sub = 510;
    dmp_ied_frame stream = make_stream(10);
    bit [31:0] st_num = 32'd10;
    int first_ports[4][2] = '{'{0, 6}, '{0, 7}, '{0, 7}, '{0, 6}};
    subscribe(stream, sub, 32'd1);
    expect_verdict(0, counters(stream, st_num, 0, LONG_TAL).serialize(), REASON_INITIAL,
                   "forwarding stream start");
    for (int distance = 1; distance <= 4; distance++) begin
      for (int pair = 0; pair < 2; pair++) begin
        for (int kind = 0; kind < 3; kind++)
        forwarding_pair(sub, stream, first_ports[distance-1][pair], distance, kind, st_num);
      end
    end
    drain_queue();
    if (records_for(sub) != 0) error($sformatf("forwarding: %0d records", records_for(sub)));
    note("forwarding at S0 distances 1 to 4 done");
  endtask

  // Frames of two subscriptions whose numbers differ in one bit, S0 1 to 4 cycles apart
  task other_subscription_pairs();
    int subs[2] = '{600, 600 ^ 512};
    dmp_ied_frame streams[2];
    bit [31:0] st_nums[2] = '{32'd100, 32'd5};
    longint s0;
    string text;
    for (int k = 0; k < 2; k++) begin
      streams[k] = make_stream(100 + k);
      subscribe(streams[k], subs[k], 32'd1);
      expect_verdict(k, counters(streams[k], st_nums[k], 0, LONG_TAL).serialize(), REASON_INITIAL,
                     "two subscriptions, stream start");
    end
    for (int distance = 1; distance <= 4; distance++) begin
      text = $sformatf("subscriptions %0d and %0d, S0 %0d apart", subs[0], subs[1], distance);
      settle();
      s0 = env.model.next_slot(vif.cycle + 120, 0);
      plan_s0(counters(streams[0], st_nums[0] + 1, 0, LONG_TAL), s0, REASON_NEW_EVENT, {
              text, ", event"});
      plan_s0(counters(streams[1], st_nums[1], 32'(distance), LONG_TAL), s0 + distance,
              REASON_RETRANSMISSION, {text, ", retransmission of the other subscription"});
      check_plans();
      st_nums[0] += 1;
    end
    note("frames of two subscriptions in neighboring slots done");
  endtask

  // A state reset or config write at host slot h, a frame at h - 1 and one at h + distance
  task host_race(int sub, dmp_ied_frame stream, int kind, int distance, ref bit [31:0] conf_rev,
                 ref bit [31:0] sq_num);
    longint h;
    dmp_ied_frame earlier;
    dmp_ied_frame later;
    bit [31:0] new_conf_rev = kind == 2 ? conf_rev ^ 32'h3 : conf_rev;
    string names[3] = '{"state reset", "config write with the clear option", "confRev change"};
    string text = $sformatf("%s, later frame %0d cycles after the command", names[kind], distance);
    stall_reader();
    settle();
    h = env.model.next_slot(vif.cycle + 150, HOST_SLOT);
    earlier = counters(stream, 32'd1, sq_num + 1, LONG_TAL);
    earlier.conf_rev = conf_rev;
    later = counters(stream, 32'd1, sq_num + 2, LONG_TAL);
    later.conf_rev = conf_rev;
    plan_s0(earlier, h - 1, REASON_RETRANSMISSION, {text, ", frame one slot before"});
    plan_s0(later, h + distance, kind == 2 ? REASON_CONFREV : REASON_INITIAL, text);
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, 32'(sub));
    env.host.write(REG_CMD_CONFREV, new_conf_rev);
    env.host.write(REG_CMD_CONFIG_FLAGS, 32'h2);
    command_at(kind == 0 ? OP_STATE_RESET : OP_CONFIG_WRITE, kind == 1, h + S0_TO_S5);
    wait_command_done();
    env.host.release_command();
    check_plans();
    sq_num += 2;
    conf_rev = new_conf_rev;
    reader_enabled = 1'b1;
  endtask

  // Host tokens against frames one slot ahead and one to four slots behind
  task host_tokens();
    int sub = 590;
    dmp_ied_frame stream = make_stream(90);
    bit [31:0] conf_rev = 32'd1;
    bit [31:0] sq_num = 32'd1;
    subscribe(stream, sub, conf_rev);
    expect_verdict(0, counters(stream, 32'd1, sq_num, LONG_TAL).serialize(), REASON_INITIAL,
                   "host token stream start");
    for (int kind = 0; kind < 3; kind++) begin
      for (int distance = 1; distance <= 4; distance++)
      host_race(sub, stream, kind, distance, conf_rev, sq_num);
    end
    drain_queue();
    if (records_for(sub) != 0) error($sformatf("host tokens: %0d records", records_for(sub)));
    note("host tokens against neighboring frames done");
  endtask

  // A config write with the clear option at S5 offset cycles before the sweeper decides
  task config_clear_race(int offset);
    int sub = 520 + offset;
    dmp_ied_frame stream = make_stream(20 + offset);
    longint c;
    string text = $sformatf(
        "config write with the clear option %0d cycles before the sweeper decision", offset
    );
    subscribe(stream, sub, 32'd1);
    stall_reader();
    c = visit_at_slot(sub, vif.cycle + 1400, offset + S0_TO_S5, HOST_SLOT);

    // Arm with TAL 0 long before the decision, so the subscription has lapsed by then
    plan_frame(2, counters(stream, 32'd1, 32'd1, 32'd0), c - 800, REASON_INITIAL, {
               text, ", arming frame"});
    check_plans();
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, 32'(sub));
    env.host.write(REG_CMD_CONFREV, 32'd1);
    env.host.write(REG_CMD_CONFIG_FLAGS, 32'h2);
    command_at(OP_CONFIG_WRITE, 1'b1, c - offset);
    wait_command_done();
    env.host.release_command();
    env.wait_until(c + 8);
    expect_flags(sub, 3'b000, text);

    // The next frame starts over and clears nothing
    expect_verdict(3, counters(stream, 32'd1, 32'd2, LONG_TAL).serialize(), REASON_INITIAL, text);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, offset == 0 ? 1 : 0, text);
    expect_records(sub, RECORD_ALARM, SOURCE_FRAME, 0, text);
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, 0, text);
    reader_enabled = 1'b1;
  endtask

  // A refresh of another subscription in the cancel window must not cancel the ALARM
  task other_subscription_cancel(int offset);
    int sub = 610 + offset;
    int other = sub ^ (offset == 1 ? 512 : offset == 2 ? 1 : 256);
    dmp_ied_frame stream = make_stream(110 + offset);
    dmp_ied_frame other_stream = make_stream(120 + offset);
    longint c;
    string text = $sformatf(
        "refresh of subscription %0d %0d cycles before the sweeper decides %0d", other, offset, sub
    );
    subscribe(stream, sub, 32'd1);
    subscribe(other_stream, other, 32'd1);
    c = visit_at_port_slot(sub, vif.cycle + 1400, offset + S0_TO_S5);
    plan_frame(2, counters(stream, 32'd1, 32'd1, 32'd0), c - 800, REASON_INITIAL, {
               text, ", arming frame"});
    plan_frame(3, counters(other_stream, 32'd1, 32'd1, LONG_TAL), c - 600, REASON_INITIAL, {
               text, ", other stream start"});
    plan_s0(counters(other_stream, 32'd1, 32'd2, LONG_TAL), c - offset - S0_TO_S5,
            REASON_RETRANSMISSION, text);
    check_plans();
    env.wait_until(c + 8);
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 1, text);
    expect_records(other, RECORD_ALARM, SOURCE_FRAME, 0, text);
    foreach (records_read[i]) begin
      if (records_read[i].info[9:0] == 10'(sub) && records_read[i].timestamp != env.model.tod_at(c))
        error($sformatf(
              "%s: ALARM stamped 0x%016h, expected 0x%016h",
              text,
              records_read[i].timestamp,
              env.model.tod_at(
                  c
              )
              ));
    end
  endtask

  // A refresh at S5 in the cycle of the sweeper ALARM for its subscription
  task same_cycle_refresh();
    int sub = 530;
    dmp_ied_frame stream = make_stream(30);
    longint c;
    longint unsigned timestamp;
    bit [31:0] st_num;
    bit [31:0] sq_num;
    bit [2:0] flags;
    bit [45:0] deadline;
    string text = "refresh in the cycle of the sweeper ALARM";
    subscribe(stream, sub, 32'd1);
    c = visit_at_port_slot(sub, vif.cycle + 1400, S0_TO_S5);
    plan_frame((slot_of(c - S0_TO_S5) + 3) % NUM_PORTS, counters(stream, 32'd1, 32'd1, 32'd0),
               c - 700, REASON_INITIAL, {text, ", arming frame"});
    plan_s0(counters(stream, 32'd1, 32'd2, 32'd1000), c - S0_TO_S5, REASON_INITIAL, text);
    check_plans();
    timestamp = env.model.tod_at(c - S0_TO_S5 - TLAST_TO_S0);
    drain_queue();

    // Sweeper ALARM first, then the frame's CLEAR, both stamped in cycle c
    if (record_order(sub) != "ALARM/sweeper CLEAR/frame")
      error($sformatf("%s: records %s, expected ALARM/sweeper CLEAR/frame", text, record_order(sub)
            ));
    foreach (records_read[i]) begin
      if (records_read[i].info[9:0] == 10'(sub) && records_read[i].timestamp != env.model.tod_at(c))
        error($sformatf(
              "%s: record stamped 0x%016h, expected 0x%016h",
              text,
              records_read[i].timestamp,
              env.model.tod_at(
                  c
              )
              ));
    end

    // The flag ends clear and the frame's deadline is stored
    read_state(sub, st_num, sq_num, flags, deadline);
    if (flags != 3'b011 || st_num != 1 || sq_num != 2 || deadline != deadline_of(
            timestamp, 32'd1000
        ))
      error($sformatf(
            "%s: state %0d/%0d flags %03b deadline 0x%012h, expected 1/2 flags 011 deadline 0x%012h",
            text,
            st_num,
            sq_num,
            flags,
            deadline,
            deadline_of(
                timestamp, 32'd1000
            )
            ));
    note("refresh in the sweeper ALARM cycle done");
  endtask

  // Two ports: the later T is processed first and the next frame lowers the deadline
  task late_margin(bit past);
    int sub = 540 + past;
    dmp_ied_frame stream = make_stream(40 + past);
    longint first_tlast;
    longint third_tlast;
    longint unsigned unit;
    bit [45:0] first_deadline;
    bit [45:0] second_deadline;
    bit found;
    string text = past ? "third frame one unit past the lowered deadline" :
        "third frame at the lowered deadline";
    subscribe(stream, sub, 32'd1);
    expect_verdict(1, counters(stream, 32'd1, 32'd1, LONG_TAL).serialize(), REASON_INITIAL, text);

    // A unit boundary between two tlast cycles whose slots put the later one first
    settle();
    found = 1'b0;
    for (first_tlast = vif.cycle + 150; first_tlast < vif.cycle + 20_000; first_tlast++) begin
      unit = tod_of(first_tlast) >> 8;
      if ((tod_of(first_tlast - 1) >> 8) != unit - 1 || tod_of(first_tlast) % 256 == 0) continue;
      if (slot_of(
              first_tlast + TLAST_TO_S0
          ) == HOST_SLOT || slot_of(
              first_tlast + TLAST_TO_S0 + 1
          ) == HOST_SLOT)
        continue;
      for (third_tlast = first_tlast + 2; third_tlast < first_tlast + 60; third_tlast++) begin
        if ((tod_of(third_tlast) >> 8) != unit + 64'(past)) continue;
        if (slot_of(
                third_tlast + TLAST_TO_S0
            ) == HOST_SLOT || slot_of(
                third_tlast + TLAST_TO_S0
            ) == slot_of(
                first_tlast + TLAST_TO_S0
            ) || slot_of(
                third_tlast + TLAST_TO_S0
            ) == slot_of(
                first_tlast + TLAST_TO_S0 + 1
            ))
          continue;
        found = 1'b1;
        break;
      end
      if (found && visit_within(sub, first_tlast - 40, third_tlast + 40)) found = 1'b0;
      if (found) break;
    end
    if (!found) error({text, ": no tlast cycles fit the plan"});
    first_deadline  = deadline_of(tod_of(first_tlast), 32'd0);
    second_deadline = deadline_of(tod_of(first_tlast - 1), 32'd0);
    if (second_deadline != first_deadline - 1 || second_deadline != unit[45:0])
      error($sformatf(
            "%s: deadlines 0x%012h and 0x%012h do not differ by one unit",
            text,
            first_deadline,
            second_deadline
            ));
    plan_frame(slot_of(first_tlast + TLAST_TO_S0), counters(stream, 32'd1, 32'd2, 32'd0),
               first_tlast, REASON_RETRANSMISSION, {text, ", later T processed first"});
    plan_frame(slot_of(first_tlast + TLAST_TO_S0 + 1), counters(stream, 32'd1, 32'd3, 32'd0),
               first_tlast - 1, REASON_RETRANSMISSION, {text, ", earlier T processed second"});
    plan_frame(slot_of(third_tlast + TLAST_TO_S0), counters(stream, 32'd1, 32'd4, LONG_TAL),
               third_tlast, REASON_RETRANSMISSION, text);
    check_plans();
    if (env.model.tod_at(
            first_tlast
        ) >> 8 != unit || env.model.tod_at(
            third_tlast
        ) >> 8 != unit + 64'(past))
      error({text, ": the time of day differs from the plan"});
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 0, text);
    expect_records(sub, RECORD_ALARM, SOURCE_FRAME, past ? 1 : 0, text);
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, past ? 1 : 0, text);
    state_read(sub);
  endtask

  // stNum across the wrap, and the distance-zero rule for stNum
  task counter_wraps();
    int sub = 550;
    dmp_ied_frame stream = make_stream(50);
    bit [31:0] st_num;
    bit [31:0] sq_num;
    bit [2:0] flags;
    bit [45:0] deadline;
    bit [31:0] st_nums[$] = '{32'hFFFF_FFFE, 32'h0000_0001};
    bit [31:0] sq_nums[$] = '{32'd3, 32'd0};
    int reasons[$] = '{REASON_INITIAL, REASON_MISSED};
    bit [31:0] st_after[$] = '{
        32'hFFFF_FFFF,
        32'h0000_0000,
        32'h0000_0000,
        32'hFFFF_FFFF,
        32'h0000_0000,
        32'hFFFF_FFFE,
        32'h0000_0001
    };
    bit [31:0] sq_after[$] = '{32'd5, 32'd6, 32'd6, 32'd6, 32'd5, 32'd9, 32'd0};
    int reasons_after[$] = '{
        REASON_INITIAL,
        REASON_RETRANSMISSION,
        REASON_DUPLICATE,
        REASON_DUPLICATE,
        REASON_STALE,
        REASON_STALE,
        REASON_NEW_EVENT
    };
    subscribe(stream, sub, 32'd1);
    foreach (st_nums[i])
      expect_verdict(i % NUM_PORTS, counters(stream, st_nums[i], sq_nums[i], LONG_TAL).serialize(),
                     reasons[i], $sformatf("stNum 0x%08h sqNum %0d", st_nums[i], sq_nums[i]));
    env.host.state_reset(sub);
    foreach (st_after[i]) begin
      expect_verdict((i + 2) % NUM_PORTS, counters(stream, st_after[i], sq_after[i], LONG_TAL
                     ).serialize(), reasons_after[i], $sformatf(
                     "stNum 0x%08h sqNum %0d after 0xFFFFFFFF", st_after[i], sq_after[i]));

      // A retransmission keeps the stored stNum
      if (i == 1) begin
        read_state(sub, st_num, sq_num, flags, deadline);
        if (st_num != 32'hFFFF_FFFF || sq_num != 32'd6)
          error($sformatf(
                "stNum 0 after 0xFFFFFFFF: state %08h/%0d, expected FFFFFFFF/6", st_num, sq_num));
      end
    end
    note("stNum wrap and distance-zero cases done");
  endtask

  // A frame older than the state arrives after a lapse
  task slow_channel();
    int sub = 560;
    dmp_ied_frame stream = make_stream(60);
    bit [31:0] st_num;
    bit [31:0] sq_num;
    bit [2:0] flags;
    bit [45:0] deadline;
    string text = "older frame after a lapse";
    subscribe(stream, sub, 32'd1);
    expect_verdict(0, counters(stream, 32'd5, 32'd0, LONG_TAL).serialize(), REASON_INITIAL, text);
    expect_verdict(1, counters(stream, 32'd6, 32'd0, 32'd0).serialize(), REASON_NEW_EVENT, text);
    env.wait_until(sweep_after(sub, vif.cycle + 100) + 8);
    if (!env.model.states[sub].alarm) error({text, ": the model raised no alarm"});
    expect_verdict(2, counters(stream, 32'd4, 32'd3, LONG_TAL).serialize(), REASON_INITIAL, text);
    read_state(sub, st_num, sq_num, flags, deadline);
    if (st_num != 4 || sq_num != 3 || (flags & 3'b101) != 3'b001)
      error($sformatf(
            "%s: state %0d/%0d flags %03b, expected 4/3 valid without alarm",
            text,
            st_num,
            sq_num,
            flags
            ));
    expect_verdict(3, counters(stream, 32'd6, 32'd1, LONG_TAL).serialize(), REASON_MISSED, {
                   text, ", stream resumes from the older state"});
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 1, text);
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, 1, text);
    expect_records(sub, RECORD_ALARM, SOURCE_FRAME, 0, text);
  endtask

  // A publisher restarts its counters with supervision disabled
  task restart_unsupervised();
    int sub = 570;
    dmp_ied_frame stream = make_stream(70, 1'b1);
    longint c;
    string text = "restart with supervision disabled";
    subscribe(stream, sub, 32'd1, 1'b0, 1'b0);
    c = sweep_after(sub, vif.cycle + 900);
    plan_frame(0, counters(stream, 32'd20, 32'd4, 32'd0), c - 700, REASON_INITIAL, {
               text, ", before the restart"});
    plan_frame(1, counters(stream, 32'd1, 32'd1, LONG_TAL), c - 500, REASON_STALE, {
               text, ", first frame after the restart"});
    plan_frame(2, counters(stream, 32'd1, 32'd2, LONG_TAL), c - 300, REASON_STALE, {
               text, ", second frame after the restart"});
    check_plans();
    env.wait_until(c + 8);
    expect_flags_masked(sub, 3'b101, 3'b101, {text, ", after the lapse"});
    expect_verdict(3, counters(stream, 32'd1, 32'd3, LONG_TAL).serialize(), REASON_INITIAL, {
                   text, ", first frame after the lapse"});
    expect_verdict(4, counters(stream, 32'd1, 32'd4, LONG_TAL).serialize(), REASON_RETRANSMISSION, {
                   text, ", stream accepted again"});
    drain_queue();
    if (records_for(sub) != 0 || model_records_total(sub) != 0)
      error($sformatf("%s: %0d records, expected none", text, records_for(sub)));
  endtask

  // An armed subscription that receives only frames failing the simulation, confRev or
  // ndsCom check
  task failed_checks();
    int sub = 580;
    dmp_ied_frame stream = make_stream(80);
    dmp_ied_frame frame;
    longint c;
    longint unsigned timestamp;
    bit [31:0] st_num;
    bit [31:0] sq_num;
    bit [2:0] flags;
    bit [45:0] deadline;
    int kind;
    string text = "failed checks while armed";
    stream.has_simulation = 1'b1;
    stream.has_ndscom = 1'b1;
    subscribe(stream, sub, 32'd1);
    c = visit_at_port_slot(sub, vif.cycle + 1400, 1 + S0_TO_S5);
    plan_frame(0, counters(stream, 32'd1, 32'd1, 32'd0), c - 800, REASON_INITIAL, {
               text, ", arming frame"});

    // Failing frames carry a long TAL, so a refresh by any of them would prevent the lapse
    for (int k = 0; k < 6; k++) begin
      frame = counters(stream, 32'd1 + 32'(k / 3), 32'd2 + 32'(k), LONG_TAL);
      kind  = k % 3;
      if (kind == 0) frame.simulation = 1'b1;
      else if (kind == 1) frame.conf_rev = 32'd2;
      else frame.ndscom = 1'b1;
      if (k < 3)
        plan_frame(k + 1, frame, c - 600 + 150 * k, REASON_SIMULATION + kind, $sformatf(
                   "%s, frame %0d", text, k));
      else if (slot_of(c - (6 - k) - S0_TO_S5) != HOST_SLOT)
        plan_s0(frame, c - (6 - k) - S0_TO_S5, REASON_SIMULATION + kind, $sformatf(
                "%s, frame %0d at S5 %0d cycles before the sweeper decision", text, k, 6 - k));
    end
    check_plans();
    timestamp = env.model.tod_at(c - 800);
    env.wait_until(c + 8);
    read_state(sub, st_num, sq_num, flags, deadline);
    if (st_num != 1 || sq_num != 1 || (flags & 3'b101) != 3'b101 || deadline != deadline_of(
            timestamp, 32'd0
        ))
      error($sformatf(
            "%s: state %0d/%0d flags %03b deadline 0x%012h, expected 1/1 with alarm and 0x%012h",
            text,
            st_num,
            sq_num,
            flags,
            deadline,
            deadline_of(
                timestamp, 32'd0
            )
            ));
    expect_verdict(4, counters(stream, 32'd1, 32'd2, LONG_TAL).serialize(), REASON_INITIAL, {
                   text, ", first passing frame"});
    drain_queue();
    expect_records(sub, RECORD_ALARM, SOURCE_SWEEPER, 1, text);
    expect_records(sub, RECORD_ALARM, SOURCE_FRAME, 0, text);
    expect_records(sub, RECORD_CLEAR, SOURCE_FRAME, 1, text);
  endtask

  function int model_records_total(int sub);
    return model_records_of(sub, RECORD_ALARM, SOURCE_SWEEPER) + model_records_of(
        sub, RECORD_ALARM, SOURCE_FRAME) + model_records_of(sub, RECORD_CLEAR, SOURCE_FRAME);
  endfunction

  task expect_flags_masked(int sub, bit [2:0] mask, bit [2:0] expected, string text);
    bit [31:0] st_num;
    bit [31:0] sq_num;
    bit [ 2:0] flags;
    bit [45:0] deadline;
    read_state(sub, st_num, sq_num, flags, deadline);
    if ((flags & mask) != expected)
      error($sformatf(
            "%s: subscription %0d state flags %03b (alarm, armed, valid), expected %03b under %03b",
            text,
            sub,
            flags,
            expected,
            mask
            ));
  endtask

  task body();
    reader_enabled = 1'b1;
    if (selected("forwarding")) begin
      forwarding();
      other_subscription_pairs();
      host_tokens();
    end
    if (selected("sweeper")) begin
      for (int offset = 0; offset <= 4; offset++) config_clear_race(offset);
      note("config writes with the clear option around the sweeper decision done");
      for (int offset = 1; offset <= 3; offset++) other_subscription_cancel(offset);
      note("refreshes of other subscriptions in the cancel window done");
      same_cycle_refresh();
      failed_checks();
      note("failed checks while armed done");
    end
    if (selected("counters")) begin
      late_margin(1'b0);
      late_margin(1'b1);
      note("late margin on two ports done");
      counter_wraps();
      slow_channel();
      note("older frame after a lapse done");
      restart_unsupervised();
      note("unsupervised restart done");
    end
    quiesce();
  endtask
endclass
