// Random APB accesses over the whole map during traffic, checked against the model

class corner_host_random_apb extends dmp_corner_test;
  localparam int STREAMS = 8;
  localparam int FIRST_SUB = 300;
  localparam int ACCESSES = 4000;

  dmp_ied_frame streams[STREAMS];
  bit [31:0] sq_num[STREAMS];
  bit running;
  bit [11:0] listed_offsets[$];
  bit [11:0] rw_offsets[$];
  longint last_action_write;
  int kinds[string];

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task traffic();
    int i;
    while (running) begin
      i = $urandom_range(0, STREAMS - 1);
      if (env.taps[i%7].jobs.size() == 0) begin
        sq_num[i]++;
        send_frame(i % 7, counters(streams[i], 32'd1, sq_num[i], i < 2 ? 32'd0 : 32'd1));
      end
      env.wait_cycles($urandom_range(2, 30));
    end
  endtask

  function void list_offsets();
    for (bit [11:0] offset = REG_ID; offset <= REG_QUEUE_AGE_LIMIT; offset += 4)
    listed_offsets.push_back(offset);
    listed_offsets.push_back(REG_ACTION_0);
    listed_offsets.push_back(REG_ACTION_1);
    for (bit [11:0] offset = REG_CMD; offset <= REG_CMD_CONFIG_FLAGS; offset += 4)
    listed_offsets.push_back(offset);
    for (bit [11:0] offset = REG_RESULT_KEY_DA_LO; offset <= REG_RESULT_DEADLINE_HI; offset += 4)
    listed_offsets.push_back(offset);
    for (bit [11:0] offset = REG_QUEUE_LEVEL; offset <= REG_QUEUE_DROP_COUNT; offset += 4)
    listed_offsets.push_back(offset);
    for (int r = 0; r < NUM_REASONS; r++) listed_offsets.push_back(REG_REASON_COUNT + 12'(4 * r));
    for (int p = 0; p < 2 * NUM_PORTS; p++)
    listed_offsets.push_back(REG_PORT_VERDICT_COUNT + 12'(4 * p));
    rw_offsets = '{
        REG_INT_ENABLE,
        REG_QUEUE_THRESHOLD,
        REG_QUEUE_AGE_LIMIT,
        REG_CMD_LOCATION,
        REG_CMD_SUB_ID,
        REG_CMD_KEY_DA_LO,
        REG_CMD_KEY_DA_HI,
        REG_CMD_KEY_VID_APPID,
        REG_CMD_ENTRY,
        REG_CMD_CONFREV,
        REG_CMD_CONFIG_FLAGS,
        REG_ACTION_0,
        REG_ACTION_1
    };
  endfunction

  // An offset that no register uses, aligned or not
  function bit [11:0] unlisted_offset();
    bit [11:0] offset;
    do offset = 12'($urandom); while (env.model.listed(offset));
    return offset;
  endfunction

  function bit [31:0] random_data();
    case ($urandom_range(
        0, 3
    ))
      0: return 32'h0;
      1: return 32'hFFFF_FFFF;
      default: return $urandom;
    endcase
  endfunction

  // One access; pslverr and read data are checked by the model and the scoreboard
  task random_access();
    bit [31:0] data;
    bit [31:0] unused;
    bit [3:0] strobe = 4'($urandom);
    bit [11:0] offset;
    bit slverr;
    int pick = $urandom_range(0, 99);
    if (pick < 35) begin
      kinds["read"]++;
      offset = listed_offsets[$urandom_range(0, listed_offsets.size()-1)];
      env.host.access(1'b0, offset, 32'h0, 4'h0, data, slverr);
    end else if (pick < 42) begin
      kinds["unlisted"]++;
      env.host.access($urandom_range(0, 1), unlisted_offset(), random_data(), strobe, data, slverr);
    end else if (pick < 67) begin
      offset = rw_offsets[$urandom_range(0, rw_offsets.size()-1)];

      // Actions change rarely, so that no verdict sees two changes between S5 and its output
      if ((offset == REG_ACTION_0 || offset == REG_ACTION_1) && vif.cycle - last_action_write < 60)
        offset = REG_CMD_CONFREV;
      if (offset == REG_ACTION_0 || offset == REG_ACTION_1) last_action_write = vif.cycle;
      kinds["read-write"]++;
      env.host.access(1'b1, offset, random_data(), strobe, unused, slverr);
    end else if (pick < 72) begin
      kinds["read-only write"]++;
      offset = listed_offsets[$urandom_range(0, listed_offsets.size()-1)];
      if (offset inside {REG_CTRL, REG_INT_STATUS, REG_CMD, REG_QUEUE_POP} ||
          (offset >= REG_INT_ENABLE && offset <= REG_ACTION_1) ||
          (offset >= REG_CMD_LOCATION && offset <= REG_CMD_CONFIG_FLAGS))
        offset = REG_QUEUE_LEVEL;
      env.host.access(1'b1, offset, random_data(), strobe, unused, slverr);
    end else if (pick < 80) begin
      kinds["INT_STATUS write"]++;
      env.host.access(1'b1, REG_INT_STATUS, random_data(), strobe, unused, slverr);
    end else if (pick < 82) begin
      kinds["CTRL write"]++;
      env.host.access(1'b1, REG_CTRL, random_data(), strobe, unused, slverr);
    end else begin
      kinds["CMD write"]++;
      command_write(strobe);
    end
  endtask

  // CMD with any opcode as merged by the strobes; table writes keep the subscribed keys
  task command_write(bit [3:0] strobe);
    bit [31:0] data = {23'($urandom), 1'($urandom), 4'($urandom), 4'($urandom)};
    bit [31:0] unused;
    bit [31:0] mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}} & 32'h10F;
    bit [31:0] merged = (env.model.cmd_value & ~mask) | (data & mask);
    bit slverr;
    if (merged[3:0] inside {OP_ENTRY_WRITE, OP_STASH_WRITE, OP_CONFIG_WRITE}) begin
      data[3:0] = 4'(OP_LOOKUP);
      strobe[0] = 1'b1;
    end
    env.host.access(1'b1, REG_CMD, data, strobe, unused, slverr);
  endtask

  task body();
    bit [31:0] data;
    list_offsets();
    for (int i = 0; i < STREAMS; i++) begin
      streams[i] = make_stream(170 + i);
      streams[i].gocb_ref = $sformatf("W%0d/LLN0$GO$g", i);
      streams[i].dat_set = "W/LLN0$d";
      streams[i].num_entries = 1;
      subscribe(streams[i], FIRST_SUB + i, 32'd1);
    end
    reader_enabled = 1'b1;
    reader_interval = 40;
    running = 1'b1;
    fork
      traffic();
    join_none
    last_action_write = -1000;
    for (int n = 1; n <= ACCESSES; n++) begin
      random_access();
      if ($urandom_range(0, 3) == 0) env.wait_cycles($urandom_range(1, 12));
      if (n % 500 == 0) note($sformatf("%0d random accesses", n));
    end
    running = 1'b0;
    foreach (kinds[kind]) note($sformatf("%0d %s accesses", kinds[kind], kind));

    // Counters compared after a quiet clear and a little more traffic
    quiesce(40);
    env.host.write(REG_CTRL, 32'h1);
    for (int i = 0; i < STREAMS; i++) begin
      sq_num[i]++;
      send_frame(i % 7, counters(streams[i], 32'd1, sq_num[i], 32'd1000));
    end
    quiesce(40);
    foreach (listed_offsets[i])
      if (listed_offsets[i] >= REG_REASON_COUNT) env.host.read(listed_offsets[i], data);
    env.host.write(REG_ACTION_0, 32'h5540_0000);
    env.host.write(REG_ACTION_1, 32'h5);
  endtask
endclass
