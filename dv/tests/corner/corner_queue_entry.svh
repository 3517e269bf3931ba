// Record entry cycles of the event queue

class corner_queue_entry extends corner_host_queue_timing;
  localparam bit [31:0] LONG_TAL = 32'd60000;

  int lapsed_next;
  int drops;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task write_at(longint access, bit [11:0] offset, bit [31:0] data);
    bit [31:0] unused;
    bit slverr;
    if (vif.cycle > access - 1)
      error($sformatf("write of 0x%03h planned for %0d, now %0d", offset, access, vif.cycle));
    env.wait_until(access - 1);
    env.host.access(1'b1, offset, data, 4'hF, unused, slverr);
    if (env.host.last_access != access)
      error(
          $sformatf(
          "write of 0x%03h completed in %0d, planned for %0d", offset, env.host.last_access, access
          ));
  endtask

  task expect_irq_at(longint c, bit expected, string text);
    if (vif.cycle > c)
      error($sformatf("%s: irq check planned for %0d, now %0d", text, c, vif.cycle));
    env.wait_until(c);
    #1;
    probes++;
    if (vif.irq !== expected)
      error($sformatf("%s: irq %0d in cycle %0d, expected %0d", text, vif.irq, c, expected));
  endtask

  // The model must have kept or dropped the record raised in cycle c as worked out here
  function void expect_dropped(longint c, bit expected, string text);
    foreach (env.model.records[k]) begin
      if (env.model.records[k].raised == c && env.model.records[k].dropped != expected)
        error($sformatf(
              "%s: the model %s the record of cycle %0d",
              text,
              env.model.records[k].dropped ? "dropped" : "kept",
              c
              ));
    end
  endfunction

  // Empty queue: one sweeper ALARM counted from r + 6 and poppable from then on
  task empty_queue();
    longint c;
    bit [31:0] data;

    arm(0, c);
    read_setup_at(c + QUEUE_VISIBLE_CYCLES - 1, REG_QUEUE_LEVEL, data);
    expect_raised(c, 1, "level one cycle early");
    expect_value(data, 32'd0, "QUEUE_LEVEL in r + 5");
    drain_queue();

    arm(1, c);
    read_setup_at(c + QUEUE_VISIBLE_CYCLES - 1, REG_QUEUE_HEAD_INFO, data);
    expect_value(data, 32'd0, "QUEUE_HEAD_INFO in r + 5");
    drain_queue();

    // A pop in r + 5 is ignored, one in r + 6 removes the record
    arm(2, c);
    write_at(c + QUEUE_VISIBLE_CYCLES - 1, REG_QUEUE_POP, 32'h1);
    env.host.read(REG_QUEUE_LEVEL, data);
    expect_value(data, 32'd1, "QUEUE_LEVEL after a pop in r + 5");
    env.host.read(REG_QUEUE_HEAD_INFO, data);
    expect_value(data, info_of(RECORD_ALARM, SOURCE_SWEEPER, FIRST_SUB + 2),
                 "head after a pop in r + 5");
    drain_queue();

    arm(3, c);
    write_at(c + QUEUE_VISIBLE_CYCLES, REG_QUEUE_POP, 32'h1);
    env.host.read(REG_QUEUE_LEVEL, data);
    expect_value(data, 32'd0, "QUEUE_LEVEL after a pop in r + 6");
    env.host.read(REG_QUEUE_HEAD_INFO, data);
    expect_value(data, 32'd0, "head after a pop in r + 6");

    // The level source raises irq in r + 7
    env.host.write(REG_QUEUE_THRESHOLD, 32'd1);
    env.host.write(REG_INT_ENABLE, 32'h01);
    arm(4, c);
    expect_irq_at(c + QUEUE_VISIBLE_CYCLES, 1'b0, "level source");
    expect_irq_at(c + QUEUE_VISIBLE_CYCLES + 1, 1'b1, "level source");
    env.host.write(REG_INT_ENABLE, 32'h00);
    drain_queue();
  endtask

  // Fill the stalled queue past full with TAL-0 streams, then let every stream lapse
  task fill();
    bit [31:0] data;
    int first_record = env.model.records.size();
    while (env.model.records.size() - first_record < QUEUE_RECORDS + 64) begin
      for (int i = 0; i < STREAMS; i++) begin
        sq_num[i]++;
        send_frame(i % NUM_PORTS, counters(streams[i], 32'd1, sq_num[i], 32'd0));
      end
      env.wait_taps_idle();
    end
    quiesce(NUM_SUBS + 64);
    env.host.read(REG_QUEUE_LEVEL, data);
    expect_value(data, QUEUE_RECORDS, "level of the full queue");
    env.host.read(REG_QUEUE_DROP_COUNT, data);
    drops = data;
    note($sformatf("queue full, %0d records dropped", drops));
  endtask

  // One CLEAR from a lapsed stream whose refresh has a long TAL, raised at its S5
  task recover(output longint r);
    int i = lapsed_next++;
    int port = i % NUM_PORTS;
    longint tlast = vif.cycle + 40;
    if (tlast < port_last_tlast[port] + TAP_RULE_CYCLES)
      tlast = port_last_tlast[port] + TAP_RULE_CYCLES;
    if (!env.model.states[FIRST_SUB+i].alarm) error($sformatf("stream %0d has not lapsed", i));
    sq_num[i]++;
    void'(send_at(port, counters(streams[i], 32'd1, sq_num[i], LONG_TAL).serialize(), tlast));
    r = frame_s5(port, tlast);
    env.wait_until(r - 8);
  endtask

  // Full queue: the admission cycle r + 4 against pops, counter clears and the status
  task full_queue_entry();
    longint r;
    bit [31:0] data;

    // Drop count in r + 4 and r + 5
    recover(r);
    read_setup_at(r + QUEUE_DECIDE_CYCLES, REG_QUEUE_DROP_COUNT, data);
    expect_raised(r, 1, "CLEAR into a full queue");
    expect_value(data, drops, "QUEUE_DROP_COUNT in r + 4");
    drops++;
    expect_dropped(r, 1'b1, "CLEAR into a full queue");
    recover(r);
    read_setup_at(r + QUEUE_DROP_COUNT_CYCLES, REG_QUEUE_DROP_COUNT, data);
    drops++;
    expect_value(data, drops, "QUEUE_DROP_COUNT in r + 5");

    // QUEUE_OVERFLOW in r + 5 and r + 6, and irq in r + 6 and r + 7
    env.host.write(REG_INT_STATUS, 32'h04);
    recover(r);
    read_setup_at(r + QUEUE_VISIBLE_CYCLES - 1, REG_INT_STATUS, data);
    expect_value(data & 32'h04, 32'h0, "QUEUE_OVERFLOW in r + 5");
    drops++;
    recover(r);
    read_setup_at(r + QUEUE_VISIBLE_CYCLES, REG_INT_STATUS, data);
    expect_value(data & 32'h04, 32'h04, "QUEUE_OVERFLOW in r + 6");
    drops++;
    env.host.write(REG_INT_STATUS, 32'h04);
    env.host.write(REG_INT_ENABLE, 32'h04);
    recover(r);
    expect_irq_at(r + QUEUE_VISIBLE_CYCLES, 1'b0, "overflow source");
    expect_irq_at(r + QUEUE_VISIBLE_CYCLES + 1, 1'b1, "overflow source");
    drops++;
    env.host.write(REG_INT_ENABLE, 32'h00);
    note("drop count and QUEUE_OVERFLOW cycles checked");

    // A counter clear in r + 4 wins over the drop, one in r + 3 does not
    recover(r);
    write_at(r + QUEUE_DECIDE_CYCLES, REG_CTRL, 32'h1);
    env.host.read(REG_QUEUE_DROP_COUNT, data);
    expect_value(data, 32'd0, "QUEUE_DROP_COUNT after a clear in r + 4");
    recover(r);
    write_at(r + QUEUE_DECIDE_CYCLES - 1, REG_CTRL, 32'h1);
    env.wait_until(r + QUEUE_DROP_COUNT_CYCLES);
    env.host.read(REG_QUEUE_DROP_COUNT, data);
    expect_value(data, 32'd1, "QUEUE_DROP_COUNT after a clear in r + 3");
    quiesce(40);
    env.host.write(REG_CTRL, 32'h1);
    drops = 0;
    note("counter clears next to a drop checked");

    // A pop in r + 3 makes room for the record, one in r + 4 does not
    recover(r);
    write_at(r + QUEUE_DECIDE_CYCLES - 1, REG_QUEUE_POP, 32'h1);
    env.wait_until(r + QUEUE_VISIBLE_CYCLES);
    env.host.read(REG_QUEUE_LEVEL, data);
    expect_value(data, QUEUE_RECORDS, "QUEUE_LEVEL after a pop in r + 3");
    env.host.read(REG_QUEUE_DROP_COUNT, data);
    expect_value(data, drops, "QUEUE_DROP_COUNT after a pop in r + 3");
    expect_dropped(r, 1'b0, "pop in r + 3");
    recover(r);
    write_at(r + QUEUE_DECIDE_CYCLES, REG_QUEUE_POP, 32'h1);
    env.wait_until(r + QUEUE_VISIBLE_CYCLES);
    env.host.read(REG_QUEUE_LEVEL, data);
    expect_value(data, QUEUE_RECORDS - 1, "QUEUE_LEVEL after a pop in r + 4");
    env.host.read(REG_QUEUE_DROP_COUNT, data);
    expect_value(data, drops + 1, "QUEUE_DROP_COUNT after a pop in r + 4");
    expect_dropped(r, 1'b1, "pop in r + 4");
    note("pops next to the admission of a record checked");
  endtask

  task body();
    for (int i = 0; i < STREAMS; i++) begin
      streams[i] = make_stream(170 + i);
      streams[i].gocb_ref = $sformatf("E%0d/LLN0$GO$g", i);
      streams[i].dat_set = "E/LLN0$d";
      streams[i].num_entries = 1;
      subscribe(streams[i], FIRST_SUB + i, 32'd1);
    end
    stall_reader();
    empty_queue();
    note("entry of a record into an empty queue checked");
    fill();
    full_queue_entry();
    drain_queue();
    note($sformatf("%0d values compared", probes));
    reader_enabled = 1'b1;
  endtask
endclass
