// Interrupt sources, enables and W1C

class corner_irq extends dmp_corner_test;
  dmp_ied_frame stream;
  int sq_num;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // Wait up to a number of cycles for irq to reach a level
  task expect_irq(bit level, int cycles, string text);
    int waited = 0;
    settle();
    while (vif.irq !== level && waited < cycles) begin
      settle();
      waited++;
    end
    if (vif.irq !== level)
      error($sformatf("%s: irq %0d after %0d cycles, expected %0d", text, vif.irq, cycles, level));
  endtask

  // irq must hold a level for a number of cycles
  task expect_irq_steady(bit level, int cycles, string text);
    repeat (cycles) begin
      settle();
      if (vif.irq !== level) begin
        error($sformatf("%s: irq %0d, expected %0d", text, vif.irq, level));
        return;
      end
    end
  endtask

  task expect_status(bit [31:0] mask, bit [31:0] expected, string text);
    bit [31:0] status;
    env.host.read(REG_INT_STATUS, status);
    if ((status & mask) != expected)
      error($sformatf(
            "%s: INT_STATUS 0x%08h, expected 0x%08h under mask 0x%08h", text, status, expected, mask
            ));
  endtask

  // One TAL-0 refresh, then wait for the sweeper to raise its ALARM
  task lapse_once(int sub);
    dmp_ied_frame frame = counters(stream, 32'd1, 32'(++sq_num), 32'd0);
    bit fresh = !env.model.states[sub].state_valid || env.model.states[sub].alarm;
    expect_verdict(sq_num % NUM_PORTS, frame.serialize(),
                   fresh ? REASON_INITIAL : REASON_RETRANSMISSION, "TAL-0 frame");
    while (!env.model.states[sub].alarm) @(negedge vif.clk);
    env.wait_cycles(QUEUE_VISIBLE_CYCLES + 2);
  endtask

  task command_done_source();
    env.host.write(REG_INT_ENABLE, 32'h08);
    expect_irq_steady(1'b0, 4, "CMD_DONE enabled, no command yet");
    env.host.config_read(150);
    expect_irq(1'b1, 4, "CMD_DONE after a command");
    expect_status(32'h08, 32'h08, "CMD_DONE after a command");
    env.host.write(REG_INT_STATUS, 32'h08);
    expect_irq(1'b0, 3, "CMD_DONE cleared");
    expect_status(32'h08, 32'h00, "CMD_DONE cleared");

    // W1C acts whatever the strobes
    env.host.config_read(150);
    expect_irq(1'b1, 4, "CMD_DONE again");
    env.host.write(REG_INT_STATUS, 32'h08, 4'h0);
    expect_irq(1'b0, 3, "CMD_DONE cleared with no strobe");

    // Writing the RO and unlisted bits changes nothing
    env.host.config_read(150);
    env.host.write(REG_INT_STATUS, 32'hFFFF_FFE3);
    expect_irq_steady(1'b1, 4, "CMD_DONE kept by a write of other bits");

    // The status is kept while disabled
    env.host.write(REG_INT_ENABLE, 32'h00);
    expect_irq(1'b0, 3, "CMD_DONE disabled");
    env.host.config_read(150);
    expect_irq_steady(1'b0, 30, "CMD_DONE disabled");
    expect_status(32'h08, 32'h08, "CMD_DONE while disabled");
    env.host.write(REG_INT_ENABLE, 32'h08);
    expect_irq(1'b1, 3, "CMD_DONE enabled late");
    env.host.write(REG_INT_STATUS, 32'h08);
    env.host.write(REG_INT_ENABLE, 32'h00);
    expect_irq(1'b0, 3, "CMD_DONE off");
    note("CMD_DONE source checked");
  endtask

  task tap_overrun_source();
    dmp_tap_job first;
    dmp_tap_job second;
    bit [31:0] count;
    ied_octets_t octets = '{8'h01, 8'h0C, 8'hCD, 8'h01};
    longint start = vif.cycle + 10;

    // Two frames with tlast 3 cycles apart on port 3
    env.host.write(REG_INT_ENABLE, 32'h10);
    first  = env.send(3, octets, start);
    second = env.send(3, octets, start + 3);
    pcap.add(octets, tod_of(start + 1), 1'b0, 1'b0, "overrun pair, first");
    pcap.add(octets, tod_of(start + 4), 1'b0, 1'b0, "overrun pair, second");
    port_last_tlast[3] = start + 4;
    while (!second.done) @(negedge vif.clk);
    if (second.tlast_cycle - first.tlast_cycle != 3)
      error($sformatf("overrun pair tlasts %0d cycles apart", second.tlast_cycle - first.tlast_cycle
            ));
    expect_irq(1'b1, 40, "TAP_OVERRUN");
    quiesce(8);
    env.host.read(REG_PORT_OVERRUN_COUNT + 12'd12, count);
    if (count != 1) error($sformatf("PORT_OVERRUN_COUNT[3] %0d, expected 1", count));
    expect_status(32'h10, 32'h10, "TAP_OVERRUN");
    env.host.write(REG_INT_STATUS, 32'h10);
    expect_irq(1'b0, 3, "TAP_OVERRUN cleared");
    env.host.write(REG_INT_ENABLE, 32'h00);
    note("TAP_OVERRUN source checked");
  endtask

  task level_source();
    bit got;
    stall_reader();
    drain_queue();
    env.host.write(REG_QUEUE_THRESHOLD, 32'd3);
    env.host.write(REG_INT_ENABLE, 32'h01);
    lapse_once(150);
    expect_irq_steady(1'b0, 8, "one record below the level threshold of 3");
    lapse_once(150);
    if (env.model.queue_level != 3)
      error($sformatf("the model holds %0d records, expected 3", env.model.queue_level));
    expect_irq(1'b1, 4, "three records at the threshold of 3");
    expect_status(32'h01, 32'h01, "three records");
    poll_queue(got);
    expect_irq(1'b0, 8, "two records after a pop");
    env.host.write(REG_QUEUE_THRESHOLD, 32'd0);
    expect_irq(1'b1, 4, "threshold 0 acts as 1");
    env.host.write(REG_QUEUE_THRESHOLD, 32'h800);
    expect_irq(1'b0, 4, "threshold 2048");
    drain_queue();
    env.host.write(REG_INT_ENABLE, 32'h00);
    note("QUEUE_LEVEL source checked");
  endtask

  // One ALARM below the level threshold, so only the age source fires
  task age_source();
    longint raised;
    longint rise;
    longint expected;
    longint unsigned timestamp;
    bit got;
    localparam int unsigned LIMIT_NS = 20_000;
    env.host.state_reset(150);
    env.host.write(REG_QUEUE_THRESHOLD, 32'd4);
    env.host.write(REG_QUEUE_AGE_LIMIT, LIMIT_NS);
    env.host.write(REG_INT_ENABLE, 32'h03);
    expect_irq_steady(1'b0, 4, "age source with an empty queue");
    lapse_once(150);
    if (env.model.queue_level != 1)
      error($sformatf("the model holds %0d records, expected one ALARM", env.model.queue_level));
    raised = env.model.records[env.model.records.size()-1].raised;
    timestamp = env.model.records[env.model.records.size()-1].timestamp;
    rise = -1;
    for (int c = 0; c < 4000 && rise < 0; c++) begin
      settle();
      if (vif.irq === 1'b1) rise = vif.cycle;
    end

    // First cycle whose time of day is LIMIT_NS past the head, plus the two flops
    expected = -1;
    for (longint c = raised; c <= rise && expected < 0; c++)
      if (env.model.tod_at(c) - timestamp >= LIMIT_NS) expected = c + 2;
    if (rise < 0) error("age source never raised irq");
    else if (rise != expected)
      error($sformatf(
            "age source raised irq in cycle %0d, expected %0d (record raised in %0d)",
            rise,
            expected,
            raised
            ));
    expect_status(32'h03, 32'h02, "one old record");
    poll_queue(got);
    expect_irq(1'b0, 4, "age source after the pop");
    env.host.write(REG_INT_ENABLE, 32'h00);
    env.host.write(REG_QUEUE_THRESHOLD, 32'd1);
    note($sformatf("QUEUE_AGE source checked, irq %0d cycles after the record", rise - raised));
  endtask

  // Byte strobes on every RW register
  task strobes();
    bit [11:0] offsets[14] = '{
        REG_INT_ENABLE,
        REG_QUEUE_THRESHOLD,
        REG_QUEUE_AGE_LIMIT,
        REG_ACTION_0,
        REG_ACTION_1,
        REG_CMD_LOCATION,
        REG_CMD_SUB_ID,
        REG_CMD_KEY_DA_LO,
        REG_CMD_KEY_DA_HI,
        REG_CMD_KEY_VID_APPID,
        REG_CMD_ENTRY,
        REG_CMD_CONFREV,
        REG_CMD_CONFIG_FLAGS,
        REG_CMD
    };
    bit [31:0] fields[14] = '{
        32'h0000_001F,
        32'h0000_0FFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_000F,
        32'h0071_11FF,
        32'h0000_03FF,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'h0FFF_FFFF,
        32'h8000_03FF,
        32'hFFFF_FFFF,
        32'h0000_0003,
        32'h0000_010F
    };
    bit [31:0] data[6] = '{
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_0000,
        32'hA5A5_A5A5,
        32'h5A5A_5A5A,
        32'h0000_0000
    };
    bit [3:0] strobe[6] = '{4'h1, 4'h4, 4'h2, 4'hA, 4'h5, 4'hF};
    bit [31:0] shadow;
    bit [31:0] mask;
    bit [31:0] value;
    bit [31:0] original;
    for (int r = 0; r < 13; r++) begin
      env.host.read(offsets[r], original);
      shadow = original;
      foreach (data[k]) begin
        mask = fields[r] & {{8{strobe[k][3]}}, {8{strobe[k][2]}}, {8{strobe[k][1]}}, {8{strobe[k][0]}}};
        env.host.write(offsets[r], data[k], strobe[k]);
        shadow = (shadow & ~mask) | (data[k] & mask);
        env.host.read(offsets[r], value);
        if (value != shadow)
          error($sformatf(
                "0x%03h after 0x%08h with strobes %04b reads 0x%08h, expected 0x%08h",
                offsets[r],
                data[k],
                strobe[k],
                value,
                shadow
                ));
      end
      env.host.write(offsets[r], original);
    end

    // A CMD write with the opcode byte only starts that command and keeps CLEAR_STATE
    env.host.write(REG_CMD_SUB_ID, 32'd150);
    env.host.read(REG_CMD, original);
    env.host.write(REG_CMD, 32'h0000_0007, 4'h1);
    wait_command_done();
    env.host.read(REG_CMD, value);
    if (value != ((original & 32'h100) | 32'h7))
      error($sformatf("CMD reads 0x%08h, expected 0x%08h", value, (original & 32'h100) | 32'h7));
    env.host.write(REG_INT_STATUS, 32'h1F);
    note("strobes checked on 14 registers");
  endtask

  task body();
    stream = make_stream(50);
    subscribe(stream, 150, 32'd1);
    expect_irq_steady(1'b0, 8, "after reset");
    env.host.write(REG_INT_STATUS, 32'h1F);
    command_done_source();
    tap_overrun_source();
    level_source();
    age_source();
    strobes();
    quiesce();
  endtask
endclass
