// Backward time steps just after a record raise

class corner_tod_step_back extends dmp_corner_test;
  localparam int STREAMS = 64;
  localparam int FIRST_SUB = 600;
  localparam int LAST_OFFSET = 6;
  localparam longint STEP_NS = -64'sd1_000_000;
  localparam longint unsigned START_NS = 64'd5_000_000_000;

  dmp_ied_frame streams[STREAMS];
  bit [31:0] sq_nums[STREAMS];
  longint raise_cycles[LAST_OFFSET+1];
  longint next_cycles[LAST_OFFSET+1];

  function new(dmp_env env, string name);
    super.new(env, name);
    env.ptp.tod_ns = START_NS;
  endfunction

  // The next sqNum of a stream with TAL 0, which always refreshes
  function dmp_ied_frame advance(int i);
    sq_nums[i] = dmp_ied_publisher::next_count(sq_nums[i]);
    return counters(streams[i], 32'd1, sq_nums[i], 32'd0);
  endfunction

  // First S0 cycle at or after earliest that belongs to a port
  function longint port_s0(longint earliest, int avoid_slot = -1);
    longint s0 = earliest;
    while (slot_of(s0) == HOST_SLOT || slot_of(s0) == avoid_slot) s0++;
    return s0;
  endfunction

  // One step offset: a late frame of stream a raises ALARM and CLEAR at r, the time of day
  // steps back in r + offset, and a frame of the lapsed stream b raises a lower CLEAR after it
  task step_case(int offset);
    int a = 2 * offset;
    int b = 2 * offset + 1;
    longint visit;
    longint s0_first;
    longint s0_late;
    longint s0_next;
    string text = $sformatf("step %0d cycles after the raise", offset);

    // Plan both frames of a between two sweeper visits of a
    quiesce();
    visit = sweep_after(FIRST_SUB + a, vif.cycle + 300);
    s0_first = port_s0(visit - S0_TO_S5 + 1);
    s0_late = port_s0(s0_first + 90);
    s0_next = port_s0(s0_late + LAST_OFFSET + 1, slot_of(s0_late));
    raise_cycles[offset] = s0_late + S0_TO_S5;
    next_cycles[offset] = s0_next + S0_TO_S5;
    plan_s0(advance(a), s0_first, REASON_INITIAL, {text, ", lapsed stream back"});
    plan_s0(advance(a), s0_late, REASON_RETRANSMISSION, {text, ", late frame"});
    plan_s0(advance(b), s0_next, REASON_INITIAL, {text, ", next lapsed stream back"});
    env.ptp.add_step(raise_cycles[offset] + offset, STEP_NS);
    note($sformatf(
         "%s: records raised in %0d, step in %0d, next record in %0d",
         text,
         raise_cycles[offset],
         raise_cycles[offset] + offset,
         next_cycles[offset]
         ));
    check_plans();
    env.wait_cycles(NUM_SUBS + 16);
  endtask

  // The model raised the case as planned, the first record after the step is the lower one,
  // and the host read it with the model's timestamp
  function void check_case(int offset);
    string text = $sformatf("step %0d cycles after the raise", offset);
    longint step = raise_cycles[offset] + offset;
    int first = -1;
    int last_before = -1;
    int first_after = -1;
    record_t next_record;
    foreach (env.model.records[i]) begin
      if (first < 0 && env.model.records[i].raised == raise_cycles[offset]) first = i;
      if (env.model.records[i].raised < step) last_before = i;
      else if (first_after < 0) first_after = i;
    end
    if (first < 0 || first + 2 >= env.model.records.size() || last_before < 0 || first_after < 0) begin
      error($sformatf("%s: the model raised no records around cycle %0d", text, step));
      return;
    end

    // Check the planned records
    next_record = env.model.records[first+2];
    if (env.model.records[first].kind != RECORD_ALARM ||
        env.model.records[first].source != SOURCE_FRAME ||
        env.model.records[first+1].kind != RECORD_CLEAR ||
        env.model.records[first+1].raised != raise_cycles[offset] ||
        env.model.records[first+1].sub_id != 10'(FIRST_SUB + 2 * offset))
      error($sformatf(
            "%s: the model did not raise a frame ALARM and CLEAR in cycle %0d",
            text,
            raise_cycles[offset]
            ));
    if (next_record.raised != next_cycles[offset] || next_record.kind != RECORD_CLEAR ||
        next_record.sub_id != 10'(FIRST_SUB + 2 * offset + 1))
      error($sformatf(
            "%s: the next model record was raised in cycle %0d, expected a CLEAR in %0d",
            text,
            next_record.raised,
            next_cycles[offset]
            ));

    // Check the lowered timestamp across the step
    if (env.model.records[first_after].timestamp >= env.model.records[last_before].timestamp)
      error($sformatf(
            "%s: the record raised in %0d is stamped %0d, not below %0d",
            text,
            env.model.records[first_after].raised,
            env.model.records[first_after].timestamp,
            env.model.records[last_before].timestamp
            ));
    note($sformatf(
         "%s: record raised in %0d stamped %0d after the one raised in %0d stamped %0d",
         text,
         env.model.records[first_after].raised,
         env.model.records[first_after].timestamp,
         env.model.records[last_before].raised,
         env.model.records[last_before].timestamp
         ));
    foreach (records_read[i]) begin
      if (records_read[i].expected.raised == env.model.records[first_after].raised &&
          records_read[i].timestamp == env.model.records[first_after].timestamp)
        return;
    end
    error($sformatf(
          "%s: the record raised in cycle %0d was not read",
          text,
          env.model.records[first_after].raised
          ));
  endfunction

  task body();
    int lowered = 0;

    // Every stream lapses with TAL 0 and the sweeper raises its ALARM
    for (int i = 0; i < STREAMS; i++) begin
      streams[i] = make_stream(300 + i, i % 2 == 1);
      subscribe(streams[i], FIRST_SUB + i, 32'd1);
    end
    reader_enabled  = 1'b1;
    reader_interval = 4;
    for (int i = 0; i < STREAMS; i++) send_frame(i % NUM_PORTS, advance(i));
    quiesce(NUM_SUBS + 64);
    note($sformatf("%0d streams lapsed, %0d records raised", STREAMS, env.model.records.size()));

    // Sweep the step over the cycles after a raise
    for (int offset = 0; offset <= LAST_OFFSET; offset++) step_case(offset);
    drain_queue();
    for (int offset = 0; offset <= LAST_OFFSET; offset++) check_case(offset);

    // One lowered timestamp per step, each read as the model gives it
    for (int i = 1; i < records_read.size(); i++)
      if (records_read[i].timestamp < records_read[i-1].timestamp) lowered++;
    if (lowered != LAST_OFFSET + 1)
      error($sformatf("%0d lowered timestamps read, expected %0d", lowered, LAST_OFFSET + 1));
    if (record_mismatches != 0 || record_decreases != 0)
      error(
          $sformatf(
          "%0d timestamps differ from the model, %0d decrease", record_mismatches, record_decreases
          ));
    $display("MEASURE records=%0d lowered=%0d", records_read.size(), lowered);
  endtask
endclass
