// Register map, strobes and access errors

class corner_registers extends dmp_corner_test;
  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C
  } access_e;

  typedef struct {
    string name;
    bit [11:0] offset;
    bit [31:0] reset;
    access_e access;
    bit [31:0] fields;
  } register_t;

  register_t registers[$];
  bit listed[int];
  bit [31:0] snapshot_values[int];

  function new(dmp_env env, string name);
    super.new(env, name);
    add("ID", REG_ID, 32'h444D_5001, ACCESS_RO);
    add("CTRL", REG_CTRL, 0, ACCESS_WO);
    add("STATUS", REG_STATUS, 0, ACCESS_RO);
    add("INT_STATUS", REG_INT_STATUS, 0, ACCESS_W1C, 32'h1C);
    add("INT_ENABLE", REG_INT_ENABLE, 0, ACCESS_RW, 32'h1F);
    add("QUEUE_THRESHOLD", REG_QUEUE_THRESHOLD, 1, ACCESS_RW, 32'hFFF);
    add("QUEUE_AGE_LIMIT", REG_QUEUE_AGE_LIMIT, 32'h000F_4240, ACCESS_RW, 32'hFFFF_FFFF);
    add("ACTION_0", REG_ACTION_0, 32'h5540_0000, ACCESS_RW, 32'hFFFF_FFFF);
    add("ACTION_1", REG_ACTION_1, 32'h5, ACCESS_RW, 32'hF);
    add("CMD", REG_CMD, 0, ACCESS_RW, 32'h10F);
    add("CMD_STATUS", REG_CMD_STATUS, 0, ACCESS_RO);
    add("CMD_LOCATION", REG_CMD_LOCATION, 0, ACCESS_RW, 32'h0071_11FF);
    add("CMD_SUB_ID", REG_CMD_SUB_ID, 0, ACCESS_RW, 32'h3FF);
    add("CMD_KEY_DA_LO", REG_CMD_KEY_DA_LO, 0, ACCESS_RW, 32'hFFFF_FFFF);
    add("CMD_KEY_DA_HI", REG_CMD_KEY_DA_HI, 0, ACCESS_RW, 32'hFFFF);
    add("CMD_KEY_VID_APPID", REG_CMD_KEY_VID_APPID, 0, ACCESS_RW, 32'h0FFF_FFFF);
    add("CMD_ENTRY", REG_CMD_ENTRY, 0, ACCESS_RW, 32'h8000_03FF);
    add("CMD_CONFREV", REG_CMD_CONFREV, 0, ACCESS_RW, 32'hFFFF_FFFF);
    add("CMD_CONFIG_FLAGS", REG_CMD_CONFIG_FLAGS, 0, ACCESS_RW, 32'h3);
    for (int i = 0; i < 13; i++)
      add($sformatf("RESULT_%0d", i), REG_RESULT_KEY_DA_LO + 12'(4 * i), 0, ACCESS_RO);
    add("QUEUE_LEVEL", REG_QUEUE_LEVEL, 0, ACCESS_RO);
    add("QUEUE_HEAD_INFO", REG_QUEUE_HEAD_INFO, 0, ACCESS_RO);
    add("QUEUE_HEAD_TS_LO", REG_QUEUE_HEAD_TS_LO, 0, ACCESS_RO);
    add("QUEUE_HEAD_TS_HI", REG_QUEUE_HEAD_TS_HI, 0, ACCESS_RO);
    add("QUEUE_POP", REG_QUEUE_POP, 0, ACCESS_WO);
    add("QUEUE_DROP_COUNT", REG_QUEUE_DROP_COUNT, 0, ACCESS_RO);
    for (int r = 0; r < NUM_REASONS; r++)
      add($sformatf("REASON_COUNT[%0d]", r), REG_REASON_COUNT + 12'(4 * r), 0, ACCESS_RO);
    for (int p = 0; p < NUM_PORTS; p++)
      add($sformatf("PORT_VERDICT_COUNT[%0d]", p), REG_PORT_VERDICT_COUNT + 12'(4 * p), 0,
          ACCESS_RO);
    for (int p = 0; p < NUM_PORTS; p++)
      add($sformatf("PORT_OVERRUN_COUNT[%0d]", p), REG_PORT_OVERRUN_COUNT + 12'(4 * p), 0,
          ACCESS_RO);
  endfunction

  function void add(string name, bit [11:0] offset, bit [31:0] reset, access_e access,
                    bit [31:0] fields = 0);
    register_t entry;
    entry.name   = name;
    entry.offset = offset;
    entry.reset  = reset;
    entry.access = access;
    entry.fields = fields;
    registers.push_back(entry);
    listed[int'(offset)] = 1'b1;
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Single accesses with the response checked

  task read_expect(bit [11:0] offset, bit [31:0] expected, string text, bit error_expected = 1'b0,
                   bit [31:0] mask = '1);
    bit [31:0] data;
    bit slverr;
    env.host.access(1'b0, offset, 32'h0, 4'h0, data, slverr);
    if (slverr != error_expected)
      error($sformatf(
            "%s: read of 0x%03h pslverr %0d, expected %0d", text, offset, slverr, error_expected));
    if ((data & mask) != (expected & mask))
      error($sformatf(
            "%s: 0x%03h reads 0x%08h, expected 0x%08h under 0x%08h",
            text,
            offset,
            data,
            expected,
            mask
            ));
  endtask

  task write_expect(bit [11:0] offset, bit [31:0] data, bit [3:0] strobe, bit error_expected,
                    string text);
    bit [31:0] unused;
    bit slverr;
    env.host.access(1'b1, offset, data, strobe, unused, slverr);
    if (slverr != error_expected)
      error($sformatf(
            "%s: write of 0x%08h to 0x%03h with strobes %04b gave pslverr %0d, expected %0d",
            text,
            data,
            offset,
            strobe,
            slverr,
            error_expected
            ));
  endtask

  task read_value(bit [11:0] offset, output bit [31:0] data);
    bit slverr;
    env.host.access(1'b0, offset, 32'h0, 4'h0, data, slverr);
    if (slverr) error($sformatf("read of 0x%03h gave pslverr", offset));
  endtask

  task wait_idle();
    bit [31:0] status;
    int polls = 0;
    do begin
      read_value(REG_CMD_STATUS, status);
      polls++;
    end while (status[0] && polls < 100);
    if (status[0]) error("command still busy after 100 polls");
  endtask

  // Every register against its reset value; STATUS.READY follows ready
  task reset_values(bit ready_high, string text);
    bit [31:0] expected;
    foreach (registers[i]) begin
      expected = registers[i].reset;
      if (registers[i].offset == REG_STATUS) expected[0] = ready_high;
      read_expect(registers[i].offset, expected, {text, ", ", registers[i].name});
    end
  endtask

  // Values of every readable register, to show that an access changed nothing
  task snapshot(bit [11:0] first = 12'h000, bit [11:0] last = 12'hFFF);
    bit [31:0] data;
    snapshot_values.delete();
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_WO) continue;
      if (registers[i].offset < first || registers[i].offset > last) continue;
      read_value(registers[i].offset, data);
      snapshot_values[int'(registers[i].offset)] = data;
    end
  endtask

  task expect_unchanged(string text);
    bit [31:0] data;
    foreach (registers[i]) begin
      if (!snapshot_values.exists(int'(registers[i].offset))) continue;
      read_value(registers[i].offset, data);
      if (data != snapshot_values[int'(registers[i].offset)])
        error($sformatf(
              "%s: %s reads 0x%08h, was 0x%08h",
              text,
              registers[i].name,
              data,
              snapshot_values[int'(registers[i].offset)]
              ));
    end
  endtask

  // Reset returns every register, then command registers refuse writes until ready
  task reset_and_init();
    bit [31:0] status;
    env.host.write(REG_QUEUE_THRESHOLD, 32'd7);
    env.host.write(REG_ACTION_0, 32'h0);
    env.host.write(REG_CMD_SUB_ID, 32'd5);
    env.host.write(REG_INT_ENABLE, 32'h1F);
    env.reset(10);
    env.wait_cycles(RESET_SYNC_CYCLES + 2);
    reset_values(1'b0, "during initialization");
    write_expect(REG_CMD_SUB_ID, 32'h3FF, 4'hF, 1'b1, "CMD_SUB_ID before ready");
    write_expect(REG_CMD, 32'h8, 4'hF, 1'b1, "CMD before ready");
    write_expect(REG_CMD_STATUS, 32'h1, 4'hF, 1'b1, "CMD_STATUS before ready");
    read_expect(REG_CMD_SUB_ID, 32'h0, "CMD_SUB_ID after a refused write");
    read_expect(REG_CMD, 32'h0, "CMD after a refused write");
    read_expect(REG_CMD_STATUS, 32'h0, "CMD_STATUS after a refused write");
    write_expect(REG_QUEUE_THRESHOLD, 32'd9, 4'hF, 1'b0, "QUEUE_THRESHOLD before ready");
    read_expect(REG_QUEUE_THRESHOLD, 32'd9, "QUEUE_THRESHOLD before ready");
    write_expect(REG_QUEUE_THRESHOLD, 32'd1, 4'hF, 1'b0, "QUEUE_THRESHOLD before ready");
    read_value(REG_STATUS, status);
    if (status[0] || vif.ready) error("initialization ended before the reset checks");
    env.wait_ready();
    env.wait_cycles(4);
    reset_values(1'b1, "after ready");
    note("reset values checked during initialization and after ready");
  endtask

  // One byte strobe at a time on every RW register; unlisted bits read 0
  task strobes();
    bit [31:0] expected;
    foreach (registers[i]) begin
      if (registers[i].access != ACCESS_RW || registers[i].offset == REG_CMD) continue;
      write_expect(registers[i].offset, 32'h0, 4'hF, 1'b0, registers[i].name);
      expected = 0;
      for (int b = 0; b < 4; b++) begin
        write_expect(registers[i].offset, 32'hFFFF_FFFF, 4'(1 << b), 1'b0, registers[i].name);
        expected |= registers[i].fields & strobe_mask(4'(1 << b));
        read_expect(registers[i].offset, expected, $sformatf(
                    "%s after byte %0d", registers[i].name, b));
      end
      write_expect(registers[i].offset, 32'h0, 4'h0, 1'b0, registers[i].name);
      read_expect(registers[i].offset, registers[i].fields, {
                  registers[i].name, " after a write with no strobe"});
      write_expect(registers[i].offset, 32'h5A5A_5A5A, 4'h6, 1'b0, registers[i].name);
      read_expect(registers[i].offset, registers[i].fields & (32'hFF5A_5AFF), {
                  registers[i].name, " after strobes 0110"});
      write_expect(registers[i].offset, registers[i].reset, 4'hF, 1'b0, registers[i].name);
    end

    // CMD merges its opcode and CLEAR_STATE bytes and starts the command either way
    env.host.write(REG_CMD_SUB_ID, 32'd760);
    write_expect(REG_CMD, 32'hFFFF_FF07, 4'hF, 1'b0, "CMD, CONFIG_READ");
    wait_idle();
    read_expect(REG_CMD, 32'h107, "CMD after a full write");
    write_expect(REG_CMD, 32'h0000_0008, 4'h1, 1'b0, "CMD, opcode byte only");
    wait_idle();
    read_expect(REG_CMD, 32'h108, "CMD after an opcode byte write");
    write_expect(REG_CMD, 32'h0000_0000, 4'h2, 1'b0, "CMD, CLEAR_STATE byte only");
    wait_idle();
    read_expect(REG_CMD, 32'h008, "CMD after a CLEAR_STATE byte write");
    note("byte strobes checked");
  endtask

  // Opcodes outside 1 to 9, as written and as merged by the strobes
  task illegal_opcodes();
    bit [31:0] opcodes[$] = '{32'h0, 32'hA, 32'hB, 32'hC, 32'hD, 32'hE, 32'hF, 32'h10A, 32'h100};
    env.host.write(REG_INT_STATUS, 32'h1C);
    read_expect(REG_INT_STATUS, 32'h0, "INT_STATUS before the illegal opcodes", 1'b0, 32'h1C);
    foreach (opcodes[i]) begin
      write_expect(REG_CMD, opcodes[i], 4'hF, 1'b1, $sformatf("CMD opcode 0x%03h", opcodes[i]));
      read_expect(REG_CMD_STATUS, 32'h0, "CMD_STATUS after an illegal opcode");
    end
    read_expect(REG_CMD, 32'h008, "CMD after illegal opcodes");
    write_expect(REG_CMD, 32'h0000_0000, 4'h1, 1'b1, "CMD, opcode byte 0 merged");
    write_expect(REG_CMD, 32'h0000_010C, 4'h3, 1'b1, "CMD, opcode 12 with CLEAR_STATE");
    read_expect(REG_CMD, 32'h008, "CMD after merged illegal opcodes");
    env.wait_cycles(CMD_MAX_CYCLES + 4);
    read_expect(REG_INT_STATUS, 32'h0, "no command ran", 1'b0, 32'h08);
    note("illegal opcodes checked");
  endtask

  // Writes to CMD and every CMD_* register while a command is busy
  task busy_writes();
    bit [11:0] offsets[10] = '{
        REG_CMD_SUB_ID,
        REG_CMD,
        REG_CMD_STATUS,
        REG_CMD_LOCATION,
        REG_CMD_KEY_DA_LO,
        REG_CMD_KEY_DA_HI,
        REG_CMD_KEY_VID_APPID,
        REG_CMD_ENTRY,
        REG_CMD_CONFREV,
        REG_CMD_CONFIG_FLAGS
    };
    longint access;
    int next;
    config_write(761, 32'h1234_5678, 1'b1, 1'b0, 1'b1);
    config_write(762, 32'h9ABC_DEF0, 1'b0, 1'b1, 1'b1);
    env.host.write(REG_CMD_SUB_ID, 32'd761);
    snapshot(REG_CMD_STATUS, REG_CMD_CONFIG_FLAGS);
    next = 0;
    while (next < 10) begin
      // CONFIG_READ written where its S0 is 8 cycles away, so 7 writes fall inside BUSY
      settle();
      access = vif.cycle + 4;
      while (slot_of(access + ACCESS_TO_S0) != 0) access ++;
      env.wait_until(access - 1);
      env.host.write(REG_CMD, 32'h7);
      if (env.host.last_access != access)
        error($sformatf("CMD access at %0d, planned %0d", env.host.last_access, access));
      for (int k = 0; k < 7 && next < 10; k++) begin
        write_expect(offsets[next], offsets[next] == REG_CMD ? 32'h8 : 32'h0000_02FA, 4'hF, 1'b1,
                     $sformatf("0x%03h while busy", offsets[next]));
        next++;
      end
      wait_idle();
      read_expect(REG_RESULT_CONFREV, 32'h1234_5678, "CONFIG_READ result with writes refused");
      read_expect(REG_RESULT_CONFIG_FLAGS, 32'h1, "CONFIG_READ result with writes refused");
      env.host.write(REG_INT_STATUS, 32'h08);
    end
    expect_unchanged("command registers after writes while busy");
    read_expect(REG_CMD, 32'h007, "CMD after writes while busy");
    note("writes while busy checked");
  endtask

  // INT_STATUS bits clear only on a 1, whatever the strobes, and RO bits ignore writes
  task write_one_to_clear();
    env.host.config_read(761);
    read_expect(REG_INT_STATUS, 32'h08, "CMD_DONE after a command", 1'b0, 32'h1F);
    write_expect(REG_INT_STATUS, 32'h0, 4'hF, 1'b0, "INT_STATUS write of 0");
    read_expect(REG_INT_STATUS, 32'h08, "CMD_DONE after writing 0", 1'b0, 32'h1F);
    write_expect(REG_INT_STATUS, 32'hFFFF_FFF7, 4'hF, 1'b0, "INT_STATUS write of other bits");
    read_expect(REG_INT_STATUS, 32'h08, "CMD_DONE after writing other bits", 1'b0, 32'h1F);
    write_expect(REG_INT_STATUS, 32'h08, 4'h0, 1'b0, "INT_STATUS write with no strobe");
    read_expect(REG_INT_STATUS, 32'h00, "CMD_DONE after W1C with no strobe", 1'b0, 32'h1F);
    note("write-one-to-clear checked");
  endtask

  // Tap-rule violations on two ports
  task overrun();
    ied_octets_t short_frame;
    ied_octets_t one_octet = '{8'h01};
    longint start;
    longint tlasts[5];
    longint single[3];
    bit [31:0] overruns_before[2];
    bit [31:0] verdicts_before[2];
    bit accepted[5] = '{1, 0, 1, 0, 1};
    bit single_accepted[3] = '{1, 0, 1};
    dmp_tap_job job;
    for (int i = 0; i < 16; i++) short_frame.push_back(i == 12 ? 8'h08 : 8'(i + 1));
    quiesce(30);
    read_value(REG_PORT_OVERRUN_COUNT + 12'd20, overruns_before[0]);
    read_value(REG_PORT_OVERRUN_COUNT + 12'd24, overruns_before[1]);
    read_value(REG_PORT_VERDICT_COUNT + 12'd20, verdicts_before[0]);
    read_value(REG_PORT_VERDICT_COUNT + 12'd24, verdicts_before[1]);
    settle();
    start  = vif.cycle + 20;

    // Port 5: eight-beat frames 8, 16, 24 and 33 cycles after the first
    tlasts = '{start + 7, start + 15, start + 23, start + 31, start + 40};
    foreach (tlasts[i]) begin
      job = env.send(5, short_frame, tlasts[i] - 7);
      pcap.add(short_frame, tod_of(tlasts[i]), 1'b0, 1'b0, $sformatf("port 5 frame %0d", i));
    end

    // Port 6: one-octet frames 1 and 9 cycles after the first
    single = '{start + 7, start + 8, start + 16};
    foreach (single[i]) begin
      job = env.send(6, one_octet, single[i]);
      pcap.add(one_octet, tod_of(single[i]), 1'b0, 1'b0, $sformatf("port 6 frame %0d", i));
    end
    port_last_tlast[5] = tlasts[4];
    port_last_tlast[6] = single[2];
    env.wait_until(tlasts[4] + VERDICT_LATENCY + 2);
    foreach (tlasts[i]) begin
      if (reason_at.exists((tlasts[i] + VERDICT_LATENCY) * NUM_PORTS + 5) != accepted[i])
        error($sformatf("port 5 frame %0d: verdict %0d, expected %0d", i, !accepted[i], accepted[i]
              ));
    end
    foreach (single[i]) begin
      if (reason_at.exists((single[i] + VERDICT_LATENCY) * NUM_PORTS + 6) != single_accepted[i])
        error($sformatf(
              "port 6 frame %0d: verdict %0d, expected %0d",
              i,
              !single_accepted[i],
              single_accepted[i]
              ));
    end
    quiesce(30);
    read_expect(REG_PORT_OVERRUN_COUNT + 12'd20, overruns_before[0] + 2, "PORT_OVERRUN_COUNT[5]");
    read_expect(REG_PORT_OVERRUN_COUNT + 12'd24, overruns_before[1] + 1, "PORT_OVERRUN_COUNT[6]");
    read_expect(REG_PORT_VERDICT_COUNT + 12'd20, verdicts_before[0] + 3, "PORT_VERDICT_COUNT[5]");
    read_expect(REG_PORT_VERDICT_COUNT + 12'd24, verdicts_before[1] + 2, "PORT_VERDICT_COUNT[6]");
    read_expect(REG_INT_STATUS, 32'h10, "TAP_OVERRUN", 1'b0, 32'h10);
    write_expect(REG_INT_STATUS, 32'h10, 4'hF, 1'b0, "TAP_OVERRUN W1C");
    read_expect(REG_INT_STATUS, 32'h00, "TAP_OVERRUN cleared", 1'b0, 32'h10);
    note("tap-rule overruns checked");
  endtask

  // A record in the queue; RO status bits and queue registers ignore writes
  task queue_record();
    int sub = 770;
    dmp_ied_frame stream = make_stream(77);
    bit [31:0] level;
    stall_reader();
    subscribe(stream, sub, 32'd1);
    expect_verdict(1, counters(stream, 32'd1, 32'd1, 32'd0).serialize(), REASON_INITIAL,
                   "TAL-0 frame for one record");
    env.wait_until(sweep_after(sub, vif.cycle + 100) + QUEUE_VISIBLE_CYCLES + 2);
    read_expect(REG_QUEUE_LEVEL, 32'd1, "one ALARM queued");
    read_expect(REG_INT_STATUS, 32'h01, "QUEUE_LEVEL source with one record", 1'b0, 32'h03);
    write_expect(REG_INT_STATUS, 32'h03, 4'hF, 1'b0, "W1C of the RO bits");
    read_expect(REG_INT_STATUS, 32'h01, "QUEUE_LEVEL source after W1C", 1'b0, 32'h03);
    read_value(REG_QUEUE_LEVEL, level);
    if (level != 1) error($sformatf("QUEUE_LEVEL %0d, expected 1", level));
  endtask

  // Results of one command, with zeros for every field it does not produce
  task expect_results(bit [31:0] expected[13], string text);
    for (int i = 0; i < 13; i++)
      read_expect(REG_RESULT_KEY_DA_LO + 12'(4 * i), expected[i], $sformatf(
                  "%s, RESULT register 0x%03h", text, REG_RESULT_KEY_DA_LO + 12'(4 * i)));
  endtask

  // Every result register is reloaded when a command completes
  task results();
    bit [31:0] expected[13];
    bit [31:0] data;
    env.host.state_read(770);
    read_value(REG_RESULT_STNUM, data);
    if (data != 1) error($sformatf("RESULT_STNUM %0d after STATE_READ, expected 1", data));

    // LOOKUP misses of the two hash examples of the specification
    env.host.claim();
    env.host.stage_key(make_key(48'h010C_CD01_0001, 12'd0, 16'h0001));
    env.host.run_command(OP_LOOKUP);
    env.host.release_command();
    expected = '{default: 0};
    expected[(REG_RESULT_HASH-REG_RESULT_KEY_DA_LO)/4] = 32'h0002_0161;
    expect_results(expected, "LOOKUP miss of the first hash example");
    env.host.claim();
    env.host.stage_key(make_key(48'h010C_CD01_01FF, 12'd100, 16'h3FFF));
    env.host.run_command(OP_LOOKUP);
    env.host.release_command();
    expected[(REG_RESULT_HASH-REG_RESULT_KEY_DA_LO)/4] = 32'h0053_01A5;
    expect_results(expected, "LOOKUP miss of the second hash example");

    // CONFIG_READ produces only the config words
    env.host.config_read(761);
    expected = '{default: 0};
    expected[(REG_RESULT_CONFREV-REG_RESULT_KEY_DA_LO)/4] = 32'h1234_5678;
    expected[(REG_RESULT_CONFIG_FLAGS-REG_RESULT_KEY_DA_LO)/4] = 32'h1;
    expect_results(expected, "CONFIG_READ");

    // A write produces nothing
    env.host.entry_write(env.host.way_place(1, 5, 1), make_key(48'h010C_CD01_0005, 12'd0, 16'h5),
                         1'b0, 5);
    expected = '{default: 0};
    expect_results(expected, "ENTRY_WRITE");
    note("result registers checked");
  endtask

  // Pops act before the next access, and a pop of an empty queue is ignored
  task pops();
    read_expect(REG_QUEUE_LEVEL, 32'd1, "QUEUE_LEVEL before the pop");
    write_expect(REG_QUEUE_POP, 32'h0, 4'h0, 1'b0, "QUEUE_POP with no strobe");
    read_expect(REG_QUEUE_LEVEL, 32'd0, "QUEUE_LEVEL right after the pop");
    read_expect(REG_QUEUE_HEAD_INFO, 32'd0, "QUEUE_HEAD_INFO of an empty queue");
    write_expect(REG_QUEUE_POP, 32'h1, 4'hF, 1'b0, "QUEUE_POP of an empty queue");
    read_expect(REG_QUEUE_LEVEL, 32'd0, "QUEUE_LEVEL after a pop of an empty queue");
    read_expect(REG_QUEUE_DROP_COUNT, 32'd0, "QUEUE_DROP_COUNT after a pop of an empty queue");
    note("pops checked");
  endtask

  // Writes to every read-only register change nothing
  task read_only_writes();
    quiesce(30);
    env.host.write(REG_INT_STATUS, 32'h1C);
    snapshot();
    foreach (registers[i]) begin
      if (registers[i].access != ACCESS_RO) continue;
      write_expect(registers[i].offset, 32'hFFFF_FFFF, 4'hF, 1'b0, registers[i].name);
      write_expect(registers[i].offset, 32'h0000_0000, 4'hF, 1'b0, registers[i].name);
    end
    expect_unchanged("after writes to read-only registers");
    note("read-only writes checked");
  endtask

  // Unlisted and misaligned offsets answer pslverr, read 0 and change nothing
  task unlisted_offsets();
    int count = 0;
    snapshot();
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (listed.exists(offset)) continue;
      read_expect(12'(offset), 32'h0, "unlisted offset", 1'b1);
      write_expect(12'(offset), 32'hFFFF_FFFF, 4'hF, 1'b1, "unlisted offset");
      count++;
    end
    foreach (registers[i]) begin
      for (int low = 1; low < 4; low++) begin
        read_expect(registers[i].offset + 12'(low), 32'h0, {"misaligned ", registers[i].name},
                    1'b1);
        write_expect(registers[i].offset + 12'(low), 32'hFFFF_FFFF, 4'hF, 1'b1, {
                     "misaligned ", registers[i].name});
        count++;
      end
    end
    env.wait_cycles(CMD_MAX_CYCLES + 4);
    expect_unchanged("after unlisted and misaligned accesses");
    note($sformatf("%0d unlisted and misaligned offsets checked", count));
  endtask

  // COUNT_CLEAR zeroes every counter at once, whatever the strobes
  task count_clear();
    bit [31:0] data;
    int nonzero = 0;
    quiesce(30);
    foreach (registers[i]) begin
      if (registers[i].offset < REG_REASON_COUNT) continue;
      read_value(registers[i].offset, data);
      if (data != 0) nonzero++;
    end
    if (nonzero < 4) error($sformatf("only %0d counters nonzero before COUNT_CLEAR", nonzero));
    snapshot();
    write_expect(REG_CTRL, 32'hFFFF_FFFE, 4'hF, 1'b0, "CTRL without COUNT_CLEAR");
    expect_unchanged("after CTRL without COUNT_CLEAR");
    write_expect(REG_CTRL, 32'h1, 4'h0, 1'b0, "COUNT_CLEAR with no strobe");
    foreach (registers[i]) begin
      if (registers[i].offset < REG_REASON_COUNT && registers[i].offset != REG_QUEUE_DROP_COUNT)
        continue;
      read_expect(registers[i].offset, 32'h0, {registers[i].name, " after COUNT_CLEAR"});
    end
    read_expect(REG_QUEUE_LEVEL, 32'd1, "QUEUE_LEVEL is not a counter");
    note("COUNT_CLEAR checked");
  endtask

  task body();
    reset_and_init();
    strobes();
    illegal_opcodes();
    busy_writes();
    write_one_to_clear();
    overrun();
    queue_record();
    results();
    read_only_writes();
    unlisted_offsets();
    count_clear();
    pops();
    reader_enabled = 1'b1;
    drain_queue();
    quiesce();
  endtask
endclass
