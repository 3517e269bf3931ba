// Table reads, empty-queue pops and sweeper edges

class top_host_reads extends dmp_top_test;
  localparam int EDGE_SUB = 5;
  localparam int EARLY_SUB = 6;
  localparam int DUE_SUB = 7;

  // Places written by the test, with what they must read back
  location_t written_places[$];
  key_t written_keys[$];
  bit written_valid[$];
  int written_subs[$];

  function new(dmp_env env);
    super.new(env);
  endfunction

  // Read one register and compare it with the expected value and with the model
  task expect_read(bit [11:0] offset, bit [31:0] expected, string what, bit model_known = 1'b1,
                   bit [31:0] mask = '1);
    bit [31:0] data;
    env.host.read(offset, data);
    if ((data & mask) != (expected & mask))
      dmp_report::error(env.host.last_access, $sformatf(
                        "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, offset, data, expected));
    if (!model_known) return;
    if (env.scoreboard.predicted_addr != offset || (env.scoreboard.predicted_known & mask) != mask)
      dmp_report::error(env.host.last_access, $sformatf(
                        "%s: the model gives no prediction for 0x%03h", what, offset));
    else if ((env.scoreboard.predicted_value & mask) != (expected & mask))
      dmp_report::error(env.host.last_access, $sformatf(
                        "%s: the model predicts 0x%08h at 0x%03h, the test 0x%08h",
                        what,
                        env.scoreboard.predicted_value,
                        offset,
                        expected
                        ));
  endtask

  // Run ENTRY_READ or STASH_READ with noise in the location fields the command ignores
  task read_place(location_t place, key_t key, bit valid, int sub, bit model_known, string what);
    bit [31:0] location = $urandom & 32'h0071_11FF;
    if (place.in_stash) location[22:20] = 3'(place.index);
    else location[16:0] = {3'h0, 1'(place.slot), 3'h0, 1'(place.way), 3'h0, 9'(place.bucket)};
    env.host.claim();
    env.host.write(REG_CMD_LOCATION, location);
    env.host.run_command(place.in_stash ? OP_STASH_READ : OP_ENTRY_READ);
    expect_read(REG_RESULT_KEY_DA_LO, key[59:28], what, model_known);
    expect_read(REG_RESULT_KEY_DA_HI, {16'h0, key[75:60]}, what, model_known);
    expect_read(REG_RESULT_KEY_VID_APPID, {4'h0, key[27:0]}, what, model_known);
    expect_read(REG_RESULT_ENTRY, {valid, 21'h0, 10'(sub)}, what, model_known);

    // Fields the command does not produce read 0
    for (bit [11:0] offset = REG_RESULT_LOCATION; offset <= REG_RESULT_DEADLINE_HI; offset += 4)
      expect_read(offset, 32'h0, what);
    env.host.release_command();
  endtask

  function string place_name(location_t place);
    if (place.in_stash) return $sformatf("stash %0d", place.index);
    return $sformatf("way %0d bucket 0x%03h slot %0d", place.way, place.bucket, place.slot);
  endfunction

  task write_place(location_t place, key_t key, bit valid, int sub);
    env.host.entry_write(place, key, valid, sub);
    written_places.push_back(place);
    written_keys.push_back(key);
    written_valid.push_back(valid);
    written_subs.push_back(sub);
  endtask

  task read_written(int index);
    read_place(written_places[index], written_keys[index], written_valid[index],
               written_subs[index], 1'b1, {"written ", place_name(written_places[index])});
  endtask

  // A place never written since initialization reads as all zeros
  task read_unwritten(location_t place);
    if (env.host.shadow_at(place).payload_known)
      dmp_report::error(env.vif.cycle, {place_name(place), " was written, pick another place"});
    read_place(place, '0, 1'b0, 0, 1'b0, {"unwritten ", place_name(place)});
  endtask

  // Queue head and level while the queue is empty
  task expect_queue_empty(string what);
    expect_read(REG_QUEUE_LEVEL, 32'h0, what);
    expect_read(REG_QUEUE_HEAD_INFO, 32'h0, what);
    expect_read(REG_QUEUE_HEAD_TS_LO, 32'h0, what);
    expect_read(REG_QUEUE_HEAD_TS_HI, 32'h0, what);
    expect_read(REG_QUEUE_DROP_COUNT, 32'h0, what);
    expect_read(REG_INT_STATUS, 32'h0, what, 1'b1, 32'h5);
  endtask

  // Check the head record against the expected one, then pop it
  task expect_record(bit kind, bit source, int sub, longint cycle, string what);
    longint unsigned timestamp = env.model.tod_at(cycle);
    bit [31:0] info = {1'b1, 13'h0, source, kind, 6'h0, 10'(sub)};
    bit [31:0] low;
    bit [31:0] high;
    expect_read(REG_QUEUE_HEAD_INFO, info, what);
    expect_read(REG_QUEUE_HEAD_TS_LO, timestamp[31:0], what);
    low = timestamp[31:0];
    expect_read(REG_QUEUE_HEAD_TS_HI, timestamp[63:32], what);
    high = timestamp[63:32];
    env.scoreboard.check_record(env.host.last_access, info, {high, low});
    env.host.write(REG_QUEUE_POP, 32'h1);
  endtask

  // The verdict outputs of a port in the verdict cycle of a frame
  task expect_verdict(int port, longint tlast, int reason, int sub, string what);
    string expected = $sformatf("%s sub %0d", reason_name(reason), sub);
    if (env.vif.cycle > tlast + VERDICT_LATENCY)
      dmp_report::error(env.vif.cycle, {what, ": verdict cycle already passed"});
    env.wait_until(tlast + VERDICT_LATENCY);
    #1;
    if (env.vif.verdict_valid[port] !== 1'b1 || env.vif.verdict_reason[port] != 5'(reason) ||
        env.vif.verdict_hit[port] !== 1'b1 || env.vif.verdict_sub_id[port] != 10'(sub))
      dmp_report::error(env.vif.cycle, $sformatf(
                        "%s: port %0d valid %0d reason %0d sub %0d, expected %s",
                        what,
                        port,
                        env.vif.verdict_valid[port],
                        env.vif.verdict_reason[port],
                        env.vif.verdict_sub_id[port],
                        expected
                        ));
  endtask

  // STATE_READ with the flags and deadline the test expects
  task expect_state(int sub, bit [2:0] flags, bit [45:0] deadline, string what);
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, 32'(sub));
    env.host.run_command(OP_STATE_READ);
    expect_read(REG_RESULT_STATE_FLAGS, {29'h0, flags}, what);
    expect_read(REG_RESULT_DEADLINE_LO, deadline[31:0], what);
    expect_read(REG_RESULT_DEADLINE_HI, {18'h0, deadline[45:32]}, what);
    env.host.release_command();
  endtask

  // Time of day in a later cycle at the nominal rate, which alternates 12 and 13 ns steps
  function longint unsigned tod_ahead(longint c);
    longint last = env.model.cycle;
    longint unsigned base = env.model.tod_at(last);
    longint unsigned step = base - env.model.tod_at(last - 1);
    longint distance = c - last;
    longint unsigned tod = base + 64'(25 * (distance / 2));
    if (distance % 2 != 0) tod += (step == 12) ? 13 : 12;
    return tod;
  endfunction

  // Send a TAL-0 frame whose deadline lies exactly offset units below now at a sweeper visit
  function bit plan_edge(int sub, int port, int offset, output longint visit, output longint tlast);
    octets_t octets = goose(subscription_key(sub), 32'd1, 32'd0, 32'(sub), 32'd0);
    longint unsigned now;
    longint unsigned deadline;
    longint s5;
    visit = next_visit(sub, env.vif.cycle + 800);
    now = tod_ahead(visit) >> 8;
    deadline = now - longint'(offset);

    // Take the latest tlast whose timestamp rounds up to the deadline
    tlast = visit;
    while (tod_ahead(tlast) > deadline * 256) tlast--;
    if (tod_ahead(tlast) <= (deadline - 1) * 256) return 1'b0;
    s5 = env.model.next_slot(tlast + TLAST_TO_S0, port) + S0_TO_S5;
    if (s5 >= visit - 3) return 1'b0;
    void'(env.send_tlast_at(port, octets, tlast));
    return 1'b1;
  endfunction

  // The visit must have seen now exactly offset units past the deadline
  function void check_edge(int sub, longint visit, longint tlast, int offset);
    bit [45:0] deadline = deadline_units(env.model.tod_at(tlast), 32'd0);
    bit [45:0] now = now_units(env.model.tod_at(visit));
    if (now != deadline + 46'(offset))
      dmp_report::error(env.vif.cycle, $sformatf(
                        "sub %0d: visit at %0d saw now %0d, deadline %0d, planned offset %0d",
                        sub,
                        visit,
                        now,
                        deadline,
                        offset
                        ));
  endfunction

  task body();
    key_t pattern_ones = make_key(48'hFFFF_FFFF_FFFF, 12'hFFF, 16'hFFFF);
    key_t pattern_a = make_key(48'hAAAA_AAAA_AAAA, 12'hAAA, 16'hAAAA);
    key_t pattern_5 = make_key(48'h5555_5555_5555, 12'h555, 16'h5555);
    bit [8:0] bucket_0;
    bit [8:0] bucket_1;
    longint visit;
    longint tlast;
    longint first_tlast;
    longint early_visit;
    longint early_tlast;
    longint due_visit;
    longint due_tlast;
    int port;
    octets_t octets;

    env.reset(10);
    env.wait_ready();

    // Pop the empty queue right after initialization
    expect_queue_empty("queue after ready");
    env.host.write(REG_QUEUE_POP, 32'h1);
    env.host.write(REG_QUEUE_POP, 32'h0, 4'h0);
    expect_queue_empty("queue after pops of the empty queue");

    // Read never-written places right after initialization
    read_unwritten(env.host.way_place(0, 0, 0));
    read_unwritten(env.host.stash_place(0));
    $display("[%0d] empty queue pops and first unwritten reads done", env.vif.cycle);

    // Write both slots of one bucket per way and three stash entries
    for (int sub = 1; sub <= 4; sub++) env.host.config_write(sub, 32'(sub), 1'b0, 1'b1, 1'b1);
    bucket_0 = hash0(subscription_key(1));
    bucket_1 = hash1(subscription_key(2));
    write_place(env.host.way_place(0, bucket_0, 1), pattern_ones, 1'b1, 1023);
    write_place(env.host.way_place(0, bucket_0, 0), subscription_key(1), 1'b1, 1);
    write_place(env.host.way_place(1, bucket_1, 0), subscription_key(2), 1'b1, 2);
    write_place(env.host.way_place(1, bucket_1, 1), pattern_a, 1'b0, 10'h155);
    write_place(env.host.stash_place(0), subscription_key(3), 1'b1, 3);
    write_place(env.host.stash_place(5), pattern_5, 1'b0, 10'h2AA);
    write_place(env.host.stash_place(7), subscription_key(4), 1'b1, 4);
    for (int sub = 1; sub <= 4; sub++) env.used_subs[sub] = 1'b1;

    // Show the written entries match their frames
    for (int sub = 1; sub <= 4; sub++)
      void'(env.send(sub, goose(subscription_key(sub), 32'd1, 32'd1, 32'(sub))));
    env.wait_verdicts();

    // Read back every written place, each after a command that left other results
    env.host.lookup(subscription_key(1));
    read_written(1);
    read_written(0);
    read_unwritten(env.host.way_place(0, 9'(bucket_0 + 1), 1));
    env.host.state_read(2);
    read_written(2);
    read_written(3);
    read_unwritten(env.host.way_place(1, 9'(bucket_1 + 3), 0));
    read_written(4);
    read_unwritten(env.host.stash_place(1));
    read_written(5);
    read_unwritten(env.host.stash_place(6));
    read_written(6);
    read_unwritten(env.host.stash_place(4));
    read_written(0);
    read_unwritten(env.host.way_place(1, 9'(bucket_1 + 100), 1));
    $display("[%0d] %0d written and 8 unwritten places read", env.vif.cycle, written_places.size());

    // Subscriptions for the sweeper cases
    env.add_subscription(subscription_key(EDGE_SUB), EDGE_SUB, 32'(EDGE_SUB));
    env.add_subscription(subscription_key(EARLY_SUB), EARLY_SUB, 32'(EARLY_SUB));
    env.add_subscription(subscription_key(DUE_SUB), DUE_SUB, 32'(DUE_SUB));

    // A frame at S5 one cycle after the sweeper ALARM sees the flag set. It repeats the
    // counters of the lapsed frame, so without the flag it would be a DUPLICATE.
    visit = next_visit(EDGE_SUB, env.vif.cycle + 700);
    while (!tlast_for_s5(visit + 1, port, tlast)) visit += NUM_SUBS;
    first_tlast = visit - 500;
    octets = goose(subscription_key(EDGE_SUB), 32'd1, 32'd0, 32'(EDGE_SUB), 32'd0);
    void'(env.send_tlast_at(EDGE_SUB, octets, first_tlast));
    octets = goose(subscription_key(EDGE_SUB), 32'd1, 32'd0, 32'(EDGE_SUB), 32'd2000);
    void'(env.send_tlast_at(port, octets, tlast));
    expect_verdict(EDGE_SUB, first_tlast, REASON_INITIAL, EDGE_SUB, "lapsing frame");
    expect_verdict(port, tlast, REASON_INITIAL, EDGE_SUB, "frame one cycle after the ALARM");
    env.wait_cycles(10);
    expect_read(REG_QUEUE_LEVEL, 32'd2, "ALARM and CLEAR around S5");
    expect_record(RECORD_ALARM, SOURCE_SWEEPER, EDGE_SUB, visit, "sweeper ALARM");
    expect_record(RECORD_CLEAR, SOURCE_FRAME, EDGE_SUB, visit + 1, "frame CLEAR");
    expect_state(EDGE_SUB, 3'b011, deadline_units(env.model.tod_at(tlast), 32'd2000),
                 "state after the CLEAR");
    $display("[%0d] frame at S5 one cycle after the sweeper ALARM in %0d", env.vif.cycle, visit);

    // Pop the queue after it drained; the next record must still come out whole
    env.wait_cycles(4);
    expect_queue_empty("queue drained");
    env.host.write(REG_QUEUE_POP, 32'h1);
    env.host.write(REG_QUEUE_POP, 32'hFFFF_FFFF);
    expect_queue_empty("queue after pops of the drained queue");

    // Deadlines one and two units below now at a sweeper visit
    if (!plan_edge(EARLY_SUB, EARLY_SUB, 1, early_visit, early_tlast))
      dmp_report::error(env.vif.cycle, "no tlast for the deadline + 1 visit");
    if (!plan_edge(DUE_SUB, DUE_SUB, 2, due_visit, due_tlast))
      dmp_report::error(env.vif.cycle, "no tlast for the deadline + 2 visit");
    env.wait_until(early_visit + 10);
    env.wait_until(due_visit + 10);
    check_edge(EARLY_SUB, early_visit, early_tlast, 1);
    check_edge(DUE_SUB, due_visit, due_tlast, 2);
    expect_read(REG_QUEUE_LEVEL, 32'd1, "only the deadline + 2 visit alarms");
    expect_record(RECORD_ALARM, SOURCE_SWEEPER, DUE_SUB, due_visit, "ALARM at deadline + 2");
    expect_state(EARLY_SUB, 3'b011, deadline_units(env.model.tod_at(early_tlast), 32'd0),
                 "no ALARM at deadline + 1");
    expect_state(DUE_SUB, 3'b111, deadline_units(env.model.tod_at(due_tlast), 32'd0),
                 "ALARM at deadline + 2");

    // Nothing until the next visit, which alarms
    env.wait_until(early_visit + NUM_SUBS / 2);
    expect_read(REG_QUEUE_LEVEL, 32'd0, "between visits");
    env.wait_until(early_visit + NUM_SUBS + 10);
    expect_read(REG_QUEUE_LEVEL, 32'd1, "next visit after deadline + 1");
    expect_record(RECORD_ALARM, SOURCE_SWEEPER, EARLY_SUB, early_visit + NUM_SUBS,
                  "ALARM at the next visit");
    expect_state(EARLY_SUB, 3'b111, deadline_units(env.model.tod_at(early_tlast), 32'd0),
                 "ALARM at the next visit");
    $display("[%0d] sweeper visits at deadline + 1 and + 2 units", env.vif.cycle);

    // A reset clears every written place
    env.reset(8);
    env.wait_ready();
    env.host.config_write(1, 32'd1, 1'b0, 1'b1, 1'b0);
    env.host.entry_write(env.host.stash_place(2), subscription_key(1), 1'b1, 1);
    void'(env.send(1, goose(subscription_key(1), 32'd1, 32'd1, 32'd1)));
    env.wait_verdicts();
    foreach (written_places[i]) begin
      read_place(env.host.stash_place(2), subscription_key(1), 1'b1, 1, 1'b1, "stash 2");
      read_unwritten(written_places[i]);
    end
    $display("[%0d] written places read as zeros after reset", env.vif.cycle);
  endtask
endclass
