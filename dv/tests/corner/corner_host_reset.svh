// Resets in mid-traffic with every register away from its reset value

class corner_host_reset extends dmp_corner_test;
  localparam int STREAMS = 4;
  localparam int FIRST_SUB = 950;
  localparam int PENDING_SUB = 960;
  localparam int RESETS = 12;
  localparam bit [31:0] LONG_TAL = 32'd60000;

  typedef struct {
    bit [11:0] offset;
    bit [31:0] value;
  } reset_value_t;

  dmp_ied_frame streams[STREAMS];
  bit [31:0] sq_num[STREAMS];
  bit running;
  bit [31:0] pending_confrev;
  reset_value_t reset_values[$];

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  function void add(bit [11:0] offset, bit [31:0] value);
    reset_value_t entry;
    entry.offset = offset;
    entry.value  = value;
    reset_values.push_back(entry);
  endfunction

  // Reset values of every readable register, with ready still low
  function void list_reset_values();
    add(REG_INT_STATUS, 32'h0);
    add(REG_REASON_COUNT + 12'(4 * REASON_RETRANSMISSION), 32'h0);
    add(REG_PORT_OVERRUN_COUNT + 12'(4 * 7), 32'h0);
    add(REG_ACTION_0, 32'h5540_0000);
    add(REG_RESULT_CONFREV, 32'h0);
    add(REG_QUEUE_THRESHOLD, 32'h1);
    add(REG_INT_ENABLE, 32'h0);
    add(REG_CMD, 32'h0);
    add(REG_CMD_STATUS, 32'h0);
    add(REG_STATUS, 32'h0);
    add(REG_ID, 32'h444D_5001);
    add(REG_CTRL, 32'h0);
    add(REG_QUEUE_AGE_LIMIT, 32'h000F_4240);
    add(REG_ACTION_1, 32'h5);
    for (bit [11:0] offset = REG_CMD_LOCATION; offset <= REG_CMD_CONFIG_FLAGS; offset += 4)
    add(offset, 32'h0);
    for (bit [11:0] offset = REG_RESULT_KEY_DA_LO; offset <= REG_RESULT_DEADLINE_HI; offset += 4)
    if (offset != REG_RESULT_CONFREV) add(offset, 32'h0);
    for (bit [11:0] offset = REG_QUEUE_LEVEL; offset <= REG_QUEUE_DROP_COUNT; offset += 4)
    add(offset, 32'h0);
    for (int r = 0; r < NUM_REASONS; r++)
    if (r != REASON_RETRANSMISSION) add(REG_REASON_COUNT + 12'(4 * r), 32'h0);
    for (int p = 0; p < NUM_PORTS; p++) add(REG_PORT_VERDICT_COUNT + 12'(4 * p), 32'h0);
    for (int p = 0; p < NUM_PORTS - 1; p++) add(REG_PORT_OVERRUN_COUNT + 12'(4 * p), 32'h0);
  endfunction

  task expect_read(bit [11:0] offset, bit [31:0] expected, string text);
    bit [31:0] data;
    bit slverr;
    env.host.access(1'b0, offset, 32'h0, 4'h0, data, slverr);
    if (slverr || data != expected)
      error($sformatf(
            "%s: 0x%03h reads 0x%08h pslverr %0d, expected 0x%08h",
            text,
            offset,
            data,
            slverr,
            expected
            ));
  endtask

  // Frames of every stream on ports 0 to 3 until stopped
  task traffic();
    while (running) begin
      for (int i = 0; i < STREAMS; i++) begin
        if (env.taps[i].jobs.size() != 0) continue;
        sq_num[i]++;
        send_frame(i, counters(streams[i], 32'd1, sq_num[i], LONG_TAL));
      end
      env.wait_cycles($urandom_range(1, 6));
    end
  endtask

  // Every register away from its reset value, nonzero counters and both sticky bits set
  task disturb(int round);
    ied_octets_t octets = '{8'h01, 8'h0C, 8'hCD, 8'h01};
    dmp_tap_job second;
    longint start;
    env.host.write(REG_INT_ENABLE, 32'h1F);
    env.host.write(REG_QUEUE_THRESHOLD, 32'(5 + round));
    env.host.write(REG_QUEUE_AGE_LIMIT, $urandom | 32'h1);
    env.host.write(REG_ACTION_0, 32'hA5A5_A5A5 ^ 32'(round));
    env.host.write(REG_ACTION_1, 32'hA);
    env.host.write(REG_CMD_LOCATION, 32'h0071_11FF);
    env.host.write(REG_CMD_KEY_DA_LO, $urandom | 32'h1);
    env.host.write(REG_CMD_KEY_DA_HI, 32'h0000_BEEF);
    env.host.write(REG_CMD_KEY_VID_APPID, 32'h0ABC_1234);
    env.host.write(REG_CMD_ENTRY, 32'h8000_0155);
    env.host.config_read(FIRST_SUB);
    start = vif.cycle + 10;
    void'(env.send(7, octets, start));
    second = env.send(7, octets, start + 3);
    port_last_tlast[7] = start + 4;
    while (!second.done) @(negedge vif.clk);
    env.wait_cycles(40);
  endtask

  // CONFIG_WRITE of PENDING_SUB written, then reset before its S5
  task reset_with_pending(int round, output longint rise);
    longint access;
    longint s5;
    longint reset_cycle;
    bit [31:0] confrev = 32'hC0DE_0000 + 32'(round);
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, PENDING_SUB);
    env.host.write(REG_CMD_CONFREV, confrev);
    env.host.write(REG_CMD_CONFIG_FLAGS, 32'h3);
    env.host.write(REG_CMD, OP_CONFIG_WRITE);
    access = env.host.last_access;
    s5 = env.model.next_slot(access + ACCESS_TO_S0, HOST_SLOT) + S0_TO_S5;
    reset_cycle = access + 1 + round % (s5 - access - 1);
    env.wait_until(reset_cycle);
    note($sformatf(
         "reset %0d in cycle %0d, %0d cycles after a CONFIG_WRITE whose S5 is %0d",
         round,
         reset_cycle,
         reset_cycle - access,
         s5
         ));
    env.reset(1 + round % 8);
    env.host.release_command();
    rise = vif.cycle;
  endtask

  // One access in the first cycle in which transfers complete, then every register
  task first_access(int round, longint rise);
    reset_value_t entry = reset_values[round/2];
    bit [31:0] data;
    bit slverr;
    longint first_end;
    env.wait_until(rise + RESET_SYNC_CYCLES - 1);
    if (round % 2 == 0) begin
      expect_read(entry.offset, entry.value, $sformatf("first access after reset %0d", round));
      first_end = env.host.last_access;
    end else if (round % 4 == 1) begin
      env.host.access(1'b1, REG_INT_ENABLE, 32'h15, 4'hF, data, slverr);
      first_end = env.host.last_access;
      if (slverr) error("INT_ENABLE write in the first cycle out of reset gave pslverr");
      expect_read(REG_INT_ENABLE, 32'h15, "INT_ENABLE written in the first cycle out of reset");
      env.host.write(REG_INT_ENABLE, 32'h0);
    end else begin
      env.host.access(1'b1, REG_CMD_SUB_ID, 32'h3FF, 4'hF, data, slverr);
      first_end = env.host.last_access;
      if (!slverr) error("CMD_SUB_ID write in the first cycle out of reset gave no pslverr");
      expect_read(REG_CMD_SUB_ID, 32'h0, "CMD_SUB_ID after a refused write out of reset");
    end
    if (first_end != rise + RESET_SYNC_CYCLES)
      error(
          $sformatf(
          "first access of round %0d ended in cycle %0d, rst_n rose in %0d", round, first_end, rise
          ));
    foreach (reset_values[i])
      expect_read(reset_values[i].offset, reset_values[i].value, $sformatf("after reset %0d", round
                  ));
    if (vif.ready) error("ready rose before the reset values were read");
  endtask

  // The CONFIG_WRITE caught by the reset has not changed the config
  task after_ready(int round);
    env.wait_ready();
    env.host.config_read(PENDING_SUB);
    expect_read(REG_RESULT_CONFREV, pending_confrev, $sformatf("config after reset %0d", round));
    expect_read(REG_RESULT_CONFIG_FLAGS, 32'h0, $sformatf("config flags after reset %0d", round));
    for (int i = 0; i < STREAMS; i++) env.host.insert(key_of(streams[i]), FIRST_SUB + i);
  endtask

  task body();
    longint rise;
    list_reset_values();
    pending_confrev = 32'h600D_0960;
    config_write(PENDING_SUB, pending_confrev, 1'b0, 1'b0, 1'b1);
    for (int i = 0; i < STREAMS; i++) begin
      streams[i] = make_stream(95 + i);
      streams[i].gocb_ref = $sformatf("R%0d/LLN0$GO$g", i);
      streams[i].dat_set = "R/LLN0$d";
      streams[i].num_entries = 1;
      subscribe(streams[i], FIRST_SUB + i, 32'd1);
    end
    running = 1'b1;
    fork
      traffic();
    join_none
    for (int round = 0; round < RESETS; round++) begin
      disturb(round);
      reset_with_pending(round, rise);
      first_access(round, rise);
      after_ready(round);
      note($sformatf("reset %0d checked", round));
    end
    running = 1'b0;
    quiesce();
  endtask
endclass
