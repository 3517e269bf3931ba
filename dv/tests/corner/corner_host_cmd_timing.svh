// Command completion edge

class corner_host_cmd_timing extends dmp_corner_test;
  localparam int SUB_A = 900;
  localparam int SUB_B = 901;
  localparam bit [31:0] CONFREV_A = 32'hA5A5_0900;
  localparam bit [31:0] CONFREV_B = 32'h5A5A_0901;
  localparam int PROBES = CMD_MAX_CYCLES + 3;
  localparam int SUB_ARMED = 905;
  localparam int SUB_IDLE = 906;
  localparam int SUB_SPARE = 907;
  localparam bit [31:0] ARMED_ST_NUM = 32'd7;

  // irq as sampled in every cycle
  bit irq_at[longint];
  key_t key_a;
  key_t key_b;
  key_t key_spare;
  int opcode_cycles[10][$];
  bit next_is_b;
  bit [31:0] result_now;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task irq_monitor();
    forever begin
      settle();
      irq_at[vif.cycle] = vif.irq;
    end
  endtask

  // Read with its setup phase in cycle x
  task read_setup_at(longint x, bit [11:0] offset, output bit [31:0] data, output bit slverr);
    if (vif.cycle > x)
      error($sformatf("read of 0x%03h planned for %0d, now %0d", offset, x, vif.cycle));
    env.wait_until(x);
    env.host.access(1'b0, offset, 32'h0, 4'h0, data, slverr);
    if (env.host.last_access != x + 1)
      error($sformatf(
            "read of 0x%03h had its access in %0d, planned %0d", offset, env.host.last_access, x + 1
            ));
  endtask

  // Write with its access phase in cycle y
  task write_access_at(longint y, bit [11:0] offset, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    if (vif.cycle > y - 1)
      error($sformatf("write of 0x%03h planned for %0d, now %0d", offset, y, vif.cycle));
    env.wait_until(y - 1);
    env.host.access(1'b1, offset, data, 4'hF, unused, slverr);
    if (env.host.last_access != y)
      error($sformatf(
            "write of 0x%03h had its access in %0d, planned %0d", offset, env.host.last_access, y));
  endtask

  // CONFIG_READ of the other subscription, written in the first cycle of the phase; the
  // result before it is the confRev of the previous command, which has completed by then
  task start_command(int phase, output longint a, input bit clear_done = 1'b0);
    bit [31:0] unused;
    bit slverr;
    env.wait_cycles(PROBES + 4);
    if (clear_done) env.host.write(REG_INT_STATUS, 32'h08);
    env.host.write(REG_CMD_SUB_ID, next_is_b ? SUB_B : SUB_A);
    a = vif.cycle + 3;
    while (slot_of(a) != phase) a++;
    write_access_at(a, REG_CMD, OP_CONFIG_READ, slverr);
    if (slverr) error($sformatf("CMD write at %0d refused", a));
    result_now = next_is_b ? CONFREV_B : CONFREV_A;
    next_is_b  = !next_is_b;
  endtask

  function longint s5_of(longint a);
    return env.model.next_slot(a + ACCESS_TO_S0, HOST_SLOT) + S0_TO_S5;
  endfunction

  // BUSY from both status registers at every setup cycle after the write
  task busy_edge(int phase, output longint done_offset);
    longint a;
    bit [31:0] data;
    bit slverr;
    bit busy[2][PROBES + 1];
    done_offset = -1;
    for (int which = 0; which < 2; which++) begin
      for (int d = 1; d <= PROBES; d++) begin
        start_command(phase, a);
        read_setup_at(a + d, which == 0 ? REG_CMD_STATUS : REG_STATUS, data, slverr);
        busy[which][d] = which == 0 ? data[0] : data[1];
      end
    end
    for (int d = 1; d <= PROBES; d++) begin
      if (busy[0][d] != busy[1][d])
        error($sformatf(
              "phase %0d, %0d cycles after the write: CMD_STATUS.BUSY %0d, STATUS.CMD_BUSY %0d",
              phase,
              d,
              busy[0][d],
              busy[1][d]
              ));
      if (busy[0][d]) done_offset = d;
    end
    for (int d = 1; d <= PROBES; d++) begin
      if (busy[0][d] != (d <= done_offset))
        error($sformatf(
              "phase %0d: BUSY %0d %0d cycles after the write, last busy cycle %0d",
              phase,
              busy[0][d],
              d,
              done_offset
              ));
    end
    if (done_offset < 1)
      error($sformatf("phase %0d: BUSY not 1 in the cycle after the write", phase));
    if (done_offset > CMD_MAX_CYCLES)
      error($sformatf(
            "phase %0d: BUSY for %0d cycles after the write, at most %0d allowed",
            phase,
            done_offset,
            CMD_MAX_CYCLES
            ));
  endtask

  // A staging write gets pslverr exactly while BUSY reads 1
  task refused_writes(int phase, longint done_offset);
    longint a;
    bit [31:0] data;
    bit slverr;
    bit read_error;
    for (int d = 2; d <= PROBES; d++) begin
      start_command(phase, a);
      write_access_at(a + d, REG_CMD_SUB_ID, 32'd77, slverr);
      if (slverr != (d <= done_offset))
        error($sformatf(
              "phase %0d: CMD_SUB_ID write %0d cycles after CMD gave pslverr %0d, expected %0d",
              phase,
              d,
              slverr,
              d <= done_offset
              ));
      env.host.access(1'b0, REG_CMD_SUB_ID, 0, 0, data, read_error);
      if (data != (slverr ? (next_is_b ? SUB_A : SUB_B) : 32'd77))
        error($sformatf(
              "phase %0d: CMD_SUB_ID reads %0d after a write with pslverr %0d", phase, data, slverr
              ));
    end
  endtask

  // Results and CMD_DONE hold their old values until completion and the new ones after it
  task completion_views(int phase, longint done_offset, longint s5_offset);
    longint a;
    bit [31:0] data;
    bit slverr;
    bit [31:0] old_result;
    for (int d = 1; d <= PROBES; d++) begin
      old_result = next_is_b ? CONFREV_A : CONFREV_B;
      start_command(phase, a);
      read_setup_at(a + d, REG_RESULT_CONFREV, data, slverr);
      if (d < done_offset && data != old_result)
        error($sformatf(
              "phase %0d: RESULT_CONFREV 0x%08h %0d cycles after the write, before completion at %0d (S5 at %0d)",
              phase,
              data,
              d,
              done_offset,
              s5_offset
              ));
      if (d > done_offset && data != result_now)
        error($sformatf(
              "phase %0d: RESULT_CONFREV 0x%08h %0d cycles after the write, after completion at %0d",
              phase,
              data,
              d,
              done_offset
              ));
    end
    for (int d = 1; d <= PROBES; d++) begin
      start_command(phase, a, 1'b1);
      read_setup_at(a + d, REG_INT_STATUS, data, slverr);
      if (d < done_offset && data[INT_CMD_DONE])
        error($sformatf(
              "phase %0d: CMD_DONE set %0d cycles after the write, before completion at %0d",
              phase,
              d,
              done_offset
              ));
      if (d > done_offset && !data[INT_CMD_DONE])
        error($sformatf(
              "phase %0d: CMD_DONE clear %0d cycles after the write, after completion at %0d",
              phase,
              d,
              done_offset
              ));
    end
  endtask

  // A W1C of CMD_DONE in the completion cycle leaves the bit set, one cycle later clears it
  task clear_race(int phase, longint done_offset);
    longint a;
    longint y;
    bit [31:0] data;
    bit slverr;
    for (int k = -3; k <= 3; k++) begin
      start_command(phase, a, 1'b1);
      y = a + done_offset + k;
      write_access_at(y, REG_INT_STATUS, 32'h08, slverr);
      env.wait_cycles(4);
      env.host.read(REG_INT_STATUS, data);
      if (data[INT_CMD_DONE] != (k <= 0))
        error($sformatf(
              "phase %0d: W1C %0d cycles from the completion cycle leaves CMD_DONE %0d, expected %0d",
              phase,
              k,
              data[INT_CMD_DONE],
              k <= 0
              ));
    end
  endtask

  function void expect_irq(longint c, bit level, string text);
    if (!irq_at.exists(c)) error($sformatf("%s: irq not sampled in cycle %0d", text, c));
    else if (irq_at[c] != level)
      error($sformatf("%s: irq %0d in cycle %0d, expected %0d", text, irq_at[c], c, level));
  endfunction

  // irq one cycle behind INT_STATUS and INT_ENABLE
  task irq_edges(int phase, longint done_offset);
    longint a;
    longint c;
    bit slverr;
    env.host.write(REG_INT_ENABLE, 32'h08);
    start_command(phase, a, 1'b1);
    c = a + done_offset;
    env.wait_until(c + 4);
    for (longint x = a + 1; x <= c; x++)
      expect_irq(x, 1'b0, $sformatf("phase %0d before completion", phase));
    expect_irq(c + 2, 1'b1, $sformatf("phase %0d two cycles after completion", phase));
    write_access_at(vif.cycle + 3, REG_INT_STATUS, 32'h08, slverr);
    c = env.host.last_access;
    env.wait_until(c + 4);
    expect_irq(c + 1, 1'b1, $sformatf("phase %0d, the cycle after a W1C", phase));
    expect_irq(c + 2, 1'b0, $sformatf("phase %0d, two cycles after a W1C", phase));
    env.host.run_command(OP_CONFIG_READ);
    write_access_at(vif.cycle + 3, REG_INT_ENABLE, 32'h00, slverr);
    c = env.host.last_access;
    env.wait_until(c + 4);
    expect_irq(c + 1, 1'b1, $sformatf("phase %0d, the cycle after the enable is cleared", phase));
    expect_irq(c + 2, 1'b0, $sformatf("phase %0d, two cycles after the enable is cleared", phase));
    write_access_at(vif.cycle + 3, REG_INT_ENABLE, 32'h08, slverr);
    c = env.host.last_access;
    env.wait_until(c + 4);
    expect_irq(c + 1, 1'b0, $sformatf("phase %0d, the cycle after the enable is set", phase));
    expect_irq(c + 2, 1'b1, $sformatf("phase %0d, two cycles after the enable is set", phase));
    env.host.write(REG_INT_ENABLE, 32'h00);
    env.host.write(REG_INT_STATUS, 32'h08);
  endtask


  // Stage one of two variants of a command whose results differ
  task stage_variant(int opcode, bit variant);
    key_t key = variant ? key_b : key_a;
    case (opcode)
      OP_ENTRY_READ:
      env.host.write(REG_CMD_LOCATION,
                     variant ? {15'h0, 1'b1, 3'h0, 1'b1, 3'h0, 9'd20} : {23'h0, 9'd10});
      OP_STASH_READ: env.host.write(REG_CMD_LOCATION, variant ? 32'h0060_0000 : 32'h0050_0000);
      OP_LOOKUP: env.host.stage_key(key);
      OP_CONFIG_READ: env.host.write(REG_CMD_SUB_ID, variant ? SUB_B : SUB_A);
      OP_STATE_READ: env.host.write(REG_CMD_SUB_ID, variant ? SUB_IDLE : SUB_ARMED);
      OP_ENTRY_WRITE, OP_STASH_WRITE: begin
        env.host.write(REG_CMD_LOCATION, {9'h0, 3'd7, 11'h0, 9'd300});
        env.host.stage_key(key_spare);
        env.host.write(REG_CMD_ENTRY, 32'h0);
      end
      default: env.host.write(REG_CMD_SUB_ID, SUB_SPARE);
    endcase
  endtask

  // The register each read command changes between its two variants, and its new value
  function bit [11:0] result_offset(int opcode);
    case (opcode)
      OP_ENTRY_READ, OP_STASH_READ: return REG_RESULT_KEY_DA_LO;
      OP_LOOKUP: return REG_RESULT_HASH;
      OP_CONFIG_READ: return REG_RESULT_CONFREV;
      OP_STATE_READ: return REG_RESULT_STNUM;
      default: return 12'h0;
    endcase
  endfunction

  function bit [31:0] result_of(int opcode, bit variant);
    key_t key = variant ? key_b : key_a;
    case (opcode)
      OP_ENTRY_READ, OP_STASH_READ: return key[59:28];
      OP_LOOKUP: return {7'h0, hash1(key), 7'h0, hash0(key)};
      OP_CONFIG_READ: return variant ? CONFREV_B : CONFREV_A;
      OP_STATE_READ: return variant ? 32'h0 : ARMED_ST_NUM;
      default: return 32'h0;
    endcase
  endfunction

  task start_op(int opcode, int phase, bit variant, bit clear_done, output longint a);
    bit slverr;
    env.wait_cycles(PROBES + 4);
    if (clear_done) env.host.write(REG_INT_STATUS, 32'h08);
    stage_variant(opcode, variant);
    a = vif.cycle + 3;
    while (slot_of(a) != phase) a++;
    write_access_at(a, REG_CMD, opcode, slverr);
    if (slverr) error($sformatf("opcode %0d written at %0d refused", opcode, a));
  endtask

  // BUSY, results and CMD_DONE of every opcode at one slot phase
  task opcode_edge(int opcode, int phase);
    longint a;
    longint done_offset = -1;
    bit busy[PROBES + 1];
    bit [31:0] data;
    bit slverr;
    bit variant = 1'b0;
    string text = $sformatf("opcode %0d at phase %0d", opcode, phase);
    for (int d = 1; d <= PROBES; d++) begin
      start_op(opcode, phase, variant, 1'b0, a);
      variant = !variant;
      read_setup_at(a + d, REG_CMD_STATUS, data, slverr);
      busy[d] = data[0];
      if (busy[d]) done_offset = d;
    end
    for (int d = 1; d <= PROBES; d++)
      if (busy[d] != (d <= done_offset))
        error($sformatf(
              "%s: BUSY %0d %0d cycles after the write, last busy cycle %0d",
              text,
              busy[d],
              d,
              done_offset
              ));
    if (done_offset < 1 || done_offset > CMD_MAX_CYCLES || a + done_offset < s5_of(a))
      error($sformatf(
            "%s: last busy cycle %0d after the write, S5 %0d", text, done_offset, s5_of(a) - a));
    opcode_cycles[opcode].push_back(int'(done_offset));

    // Old results in the cycle before completion, new ones in the cycle after it
    if (result_offset(opcode) != 0) begin
      for (int k = -1; k <= 1; k += 2) begin
        start_op(opcode, phase, variant, 1'b0, a);
        read_setup_at(a + done_offset + k, result_offset(opcode), data, slverr);
        if (data != result_of(opcode, k < 0 ? !variant : variant))
          error($sformatf(
                "%s: 0x%03h reads 0x%08h %0d cycles after the write, completion at %0d",
                text,
                result_offset(
                    opcode
                ),
                data,
                done_offset + k,
                done_offset
                ));
        variant = !variant;
      end
    end
    for (int k = -1; k <= 1; k += 2) begin
      start_op(opcode, phase, variant, 1'b1, a);
      variant = !variant;
      read_setup_at(a + done_offset + k, REG_INT_STATUS, data, slverr);
      if (data[INT_CMD_DONE] != (k > 0))
        error($sformatf(
              "%s: CMD_DONE %0d %0d cycles after the write, completion at %0d",
              text,
              data[INT_CMD_DONE],
              done_offset + k,
              done_offset
              ));
    end
  endtask

  // Entries, a stash pair and an armed state for the read commands
  task prepare_opcodes();
    dmp_ied_frame stream = make_stream(190);
    key_a = make_key(48'h010C_CD01_0A0A, 12'd0, 16'h0A0A);
    key_b = make_key(48'h010C_CD01_0B0B, 12'd11, 16'h0B0B);
    key_spare = make_key(48'h010C_CD01_0C0C, 12'd0, 16'h0C0C);
    config_write(SUB_IDLE, 32'd1, 1'b0, 1'b1, 1'b1);
    env.host.entry_write(env.host.way_place(0, 10, 0), key_a, 1'b0, 11);
    env.host.entry_write(env.host.way_place(1, 20, 1), key_b, 1'b0, 22);
    env.host.entry_write(env.host.stash_place(5), key_a, 1'b0, 55);
    env.host.entry_write(env.host.stash_place(6), key_b, 1'b0, 66);
    subscribe(stream, SUB_ARMED, 32'd1);
    expect_verdict(4, counters(stream, ARMED_ST_NUM, 32'd1, 32'd60000).serialize(), REASON_INITIAL,
                   "frame for the STATE_READ variant");
  endtask

  task body();
    longint done_offset;
    longint a;
    fork
      irq_monitor();
    join_none
    config_write(SUB_A, CONFREV_A, 1'b0, 1'b1, 1'b1);
    config_write(SUB_B, CONFREV_B, 1'b1, 1'b0, 1'b1);
    env.host.claim();
    for (int phase = 0; phase < SLOT_PERIOD; phase++) begin
      // Run each step on a fresh command written in the same slot phase
      busy_edge(phase, done_offset);
      start_command(phase, a);
      note($sformatf(
           "phase %0d: S5 %0d and completion %0d cycles after the CMD write",
           phase,
           s5_of(
               a
           ) - a,
           done_offset
           ));
      if (a + done_offset < s5_of(a))
        error($sformatf(
              "phase %0d: completion %0d cycles after the write, before S5 at %0d",
              phase,
              done_offset,
              s5_of(
                  a
              ) - a
              ));
      refused_writes(phase, done_offset);
      completion_views(phase, done_offset, s5_of(a) - a);
      clear_race(phase, done_offset);
      irq_edges(phase, done_offset);
      note($sformatf("phase %0d checked", phase));
    end
    env.host.release_command();
    prepare_opcodes();
    env.host.claim();
    for (int opcode = 1; opcode <= 9; opcode++) begin
      for (int phase = 0; phase < SLOT_PERIOD; phase++) opcode_edge(opcode, phase);
      note($sformatf(
           "opcode %0d: last busy cycle %0d to %0d after the write over the phases",
           opcode,
           opcode_cycles[opcode].min() [0],
           opcode_cycles[opcode].max() [0]
           ));
    end
    env.host.release_command();
  endtask
endclass
