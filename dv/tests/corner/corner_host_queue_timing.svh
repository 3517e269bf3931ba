// Queue visibility bound, head stability and the level threshold at a full queue

class corner_host_queue_timing extends dmp_corner_test;
  localparam int FIRST_SUB = 970;
  localparam int STREAMS = 32;
  localparam int LATE_CYCLES = 300;

  dmp_ied_frame streams[STREAMS];
  bit [31:0] sq_num[STREAMS];
  int probes;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  function bit [31:0] info_of(bit kind, bit source, int sub);
    return {1'b1, 13'h0, source, kind, 6'h0, 10'(sub)};
  endfunction

  task read_setup_at(longint x, bit [11:0] offset, output bit [31:0] data);
    bit slverr;
    if (vif.cycle > x)
      error($sformatf("read of 0x%03h planned for %0d, now %0d", offset, x, vif.cycle));
    env.wait_until(x);
    env.host.access(1'b0, offset, 32'h0, 4'h0, data, slverr);
    if (slverr) error($sformatf("read of 0x%03h gave pslverr", offset));
  endtask

  function void expect_value(bit [31:0] data, bit [31:0] expected, string text);
    probes++;
    if (data != expected)
      error($sformatf("%s: reads 0x%08h, expected 0x%08h", text, data, expected));
  endfunction

  // Arm a stream with TAL 0 and return the sweeper decision that raises its ALARM
  task arm(int i, output longint visit);
    dmp_tap_job job;
    bit [45:0] deadline;
    sq_num[i]++;
    job = send(i % NUM_PORTS, counters(streams[i], 32'd1, sq_num[i], 32'd0).serialize());
    while (!job.done) @(negedge vif.clk);
    deadline = deadline_of(env.model.tod_at(job.tlast_cycle), 32'd0);
    visit = sweep_after(FIRST_SUB + i, frame_s5(i % NUM_PORTS, job.tlast_cycle) + 4);
    while (!units_at_least(now_units(tod_of(visit)), deadline + GRACE_UNITS)) visit += NUM_SUBS;
  endtask

  // The model must raise the record in the cycle worked out here
  function void expect_raised(longint c, int count, string text);
    int found = 0;
    foreach (env.model.records[k]) if (env.model.records[k].raised == c) found++;
    if (found != count)
      error($sformatf(
            "%s: the model raised %0d records in cycle %0d, expected %0d", text, found, c, count));
  endfunction

  // A sweeper ALARM into an empty queue, read in the first cycle it is counted
  task sweeper_bound(int i, bit [11:0] offset);
    longint c;
    bit [31:0] data;
    longint unsigned stamp;
    string text = $sformatf(
        "sweeper ALARM, 0x%03h read %0d cycles after it", offset, QUEUE_VISIBLE_CYCLES
    );
    arm(i, c);
    read_setup_at(c + QUEUE_VISIBLE_CYCLES, offset, data);
    expect_raised(c, 1, text);
    stamp = env.model.tod_at(c);
    case (offset)
      REG_QUEUE_LEVEL: expect_value(data, 32'd1, text);
      REG_QUEUE_HEAD_INFO:
      expect_value(data, info_of(RECORD_ALARM, SOURCE_SWEEPER, FIRST_SUB + i), text);
      REG_QUEUE_HEAD_TS_LO: expect_value(data, stamp[31:0], text);
      default: expect_value(data, stamp[63:32], text);
    endcase
    drain_queue();
  endtask

  // A late frame raises ALARM and CLEAR at its S5, both counted 6 cycles later
  task frame_bound(int i, bit [11:0] offset);
    longint visit;
    longint first;
    longint second;
    longint s5;
    bit [31:0] data;
    string text = $sformatf(
        "frame ALARM and CLEAR, 0x%03h read %0d cycles after them", offset, QUEUE_VISIBLE_CYCLES
    );
    visit  = sweep_after(FIRST_SUB + i, vif.cycle + 200);
    first  = visit + 3;
    second = first + LATE_CYCLES;
    sq_num[i]++;
    void'(send_at(i % NUM_PORTS, counters(streams[i], 32'd1, sq_num[i], 32'd0).serialize(), first));
    sq_num[i]++;
    void'(send_at(
        i % NUM_PORTS, counters(streams[i], 32'd1, sq_num[i], 32'd1000).serialize(), second
    ));
    s5 = frame_s5(i % NUM_PORTS, second);
    if (s5 >= visit + NUM_SUBS) error($sformatf("%s: the sweeper visits before S5", text));
    read_setup_at(s5 + QUEUE_VISIBLE_CYCLES, offset, data);
    expect_raised(s5, 2, text);
    if (offset == REG_QUEUE_LEVEL) expect_value(data, 32'd2, text);
    else expect_value(data, info_of(RECORD_ALARM, SOURCE_FRAME, FIRST_SUB + i), text);
    drain_queue();
  endtask

  // The head keeps its record while others arrive behind it
  task head_stable(int i, int j);
    longint c;
    longint second;
    bit [31:0] data;
    bit [31:0] head;
    bit [31:0] stamp;
    arm(i, c);
    env.wait_until(c + QUEUE_VISIBLE_CYCLES + 1);
    env.host.read(REG_QUEUE_HEAD_INFO, head);
    env.host.read(REG_QUEUE_HEAD_TS_LO, stamp);
    expect_value(head, info_of(RECORD_ALARM, SOURCE_SWEEPER, FIRST_SUB + i), "head before others");
    arm(j, second);
    if (second < vif.cycle + 4) error("second ALARM comes too early for the head reads");
    for (longint x = second - 2; x <= second + QUEUE_VISIBLE_CYCLES + 2; x += 2) begin
      read_setup_at(x, (x / 2) % 2 == 0 ? REG_QUEUE_HEAD_INFO : REG_QUEUE_HEAD_TS_LO, data);
      expect_value(data, (x / 2) % 2 == 0 ? head : stamp, $sformatf(
                   "head %0d cycles from a new record", x - second));
    end
    read_setup_at(vif.cycle, REG_QUEUE_LEVEL, data);
    expect_value(data, 32'd2, "level with two records");
    drain_queue();
  endtask

  task expect_level_source(bit [31:0] threshold, bit expected, string text);
    bit [31:0] data;
    env.host.write(REG_QUEUE_THRESHOLD, threshold);
    env.wait_cycles(4);
    env.host.read(REG_INT_STATUS, data);
    expect_value({31'h0, data[INT_QUEUE_LEVEL]}, {31'h0, expected}, $sformatf(
                 "%s, QUEUE_THRESHOLD 0x%03h", text, threshold));
    env.wait_cycles(3);
    expect_value({31'h0, vif.irq}, {31'h0, expected}, $sformatf(
                 "irq of the level source, %s, QUEUE_THRESHOLD 0x%03h", text, threshold));
  endtask

  // Fill the queue past 2,048 records with late frames, host stalled
  task full_queue();
    int round = 0;
    bit [31:0] data;
    int raised;
    int first_record = env.model.records.size();
    dmp_ied_frame frame;
    env.host.write(REG_INT_STATUS, 32'h1F);
    env.host.write(REG_INT_ENABLE, 32'h01);
    while (env.model.records.size() - first_record < QUEUE_RECORDS + 100) begin
      round++;
      for (int i = 0; i < STREAMS; i++) begin
        sq_num[i]++;
        frame = counters(streams[i], 32'd1, sq_num[i], 32'd0);
        send_frame(i % NUM_PORTS, frame);
      end
      env.wait_taps_idle();
      if (round % 10 == 0)
        note($sformatf("%0d records raised", env.model.records.size() - first_record));
    end

    // Let the sweeper flag every stream, so that nothing more is raised
    quiesce(NUM_SUBS + 64);
    raised = env.model.records.size() - first_record;
    env.host.read(REG_QUEUE_LEVEL, data);
    expect_value(data, QUEUE_RECORDS, "level of a full queue");
    env.host.read(REG_QUEUE_DROP_COUNT, data);
    expect_value(data, raised - QUEUE_RECORDS, "drop count of a full queue");
    expect_level_source(32'h800, 1'b1, "full queue");
    expect_level_source(32'h801, 1'b0, "full queue");
    expect_level_source(32'hFFF, 1'b0, "full queue");
    expect_level_source(32'h7FF, 1'b1, "full queue");
    expect_level_source(32'h000, 1'b1, "full queue");

    // A record raised while full is dropped and sets the overflow bit again
    env.host.write(REG_INT_STATUS, 32'h04);
    env.host.read(REG_INT_STATUS, data);
    expect_value(data & 32'h04, 32'h0, "QUEUE_OVERFLOW cleared with the queue full");
    sq_num[0]++;
    send_frame(0, counters(streams[0], 32'd1, sq_num[0], 32'd60000));
    quiesce(QUEUE_VISIBLE_CYCLES + 8);
    env.host.read(REG_QUEUE_DROP_COUNT, data);
    expect_value(data, raised + 1 - QUEUE_RECORDS, "drop count after one more CLEAR");
    env.host.read(REG_INT_STATUS, data);
    expect_value(data & 32'h04, 32'h04, "QUEUE_OVERFLOW after one more drop");

    // One pop leaves 2,047 records
    env.host.write(REG_QUEUE_POP, 32'h1);
    env.host.read(REG_QUEUE_LEVEL, data);
    expect_value(data, QUEUE_RECORDS - 1, "level after one pop of a full queue");
    expect_level_source(32'h800, 1'b0, "2,047 records");
    expect_level_source(32'h7FF, 1'b1, "2,047 records");
    env.host.write(REG_INT_ENABLE, 32'h00);
    env.host.write(REG_QUEUE_THRESHOLD, 32'h1);
    drain_queue();
    env.host.read(REG_QUEUE_DROP_COUNT, data);
    expect_value(data, raised + 1 - QUEUE_RECORDS, "drop count after the drain");
  endtask

  task body();
    for (int i = 0; i < STREAMS; i++) begin
      streams[i] = make_stream(130 + i);
      streams[i].gocb_ref = $sformatf("V%0d/LLN0$GO$g", i);
      streams[i].dat_set = "V/LLN0$d";
      streams[i].num_entries = 1;
      subscribe(streams[i], FIRST_SUB + i, 32'd1);
    end
    stall_reader();
    sweeper_bound(0, REG_QUEUE_LEVEL);
    sweeper_bound(1, REG_QUEUE_HEAD_INFO);
    sweeper_bound(2, REG_QUEUE_HEAD_TS_LO);
    sweeper_bound(3, REG_QUEUE_HEAD_TS_HI);
    note("sweeper records at the visibility bound checked");
    frame_bound(4, REG_QUEUE_LEVEL);
    frame_bound(5, REG_QUEUE_HEAD_INFO);
    note("frame records at the visibility bound checked");
    head_stable(6, 7);
    note("head stability checked");
    full_queue();
    note($sformatf("full queue checked, %0d values compared", probes));
    reader_enabled = 1'b1;
  endtask
endclass
