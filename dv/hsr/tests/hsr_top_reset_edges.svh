// Reset edges: the rise of ready, a flush and a SeqNr write cut by reset, state after reset

class hsr_top_reset_edges extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  function void check(bit condition, string text);
    if (!condition) dmp_hsr_report::error(env.cycle(), text);
  endfunction

  // Accesses with the access phase in exactly this cycle
  task access_at(longint access_cycle, bit write, bit [11:0] addr, bit [31:0] wdata,
                 output bit [31:0] rdata, output bit error);
    env.wait_until(access_cycle - 1);
    env.host.access(write, addr, wdata, 4'hF, rdata, error);
    check(env.host.last_access == access_cycle, $sformatf(
          "access to 0x%03h meant for cycle %0d came in cycle %0d",
          addr,
          access_cycle,
          env.host.last_access
          ));
  endtask

  task expect_read(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] data;
    env.host.read(addr, data);
    check((data & mask) == expected, $sformatf(
          "%s: read 0x%08h from 0x%03h, expected 0x%08h under mask 0x%08h",
          what,
          data,
          addr,
          expected,
          mask
          ));
  endtask

  // Release reset and return the cycle in which ready will rise
  task release_reset(int low_cycles, output longint ready_cycle);
    env.reset(low_cycles);
    env.wait_cycles(1);
    ready_cycle = env.model.ready_cycle;
  endtask

  // One reset with accesses placed around the rise of ready
  task ready_edge(int round);
    longint ready_cycle;
    bit [31:0] data;
    bit error;
    bit [47:0] source = node(40 + round);
    dmp_hsr_model_octets_t octets = hsr(source, 16'(round));

    release_reset(2 + round, ready_cycle);

    // Enable in the first cycles out of reset, so that frames from the rise of ready are
    // decided, and place frames on each tap one cycle before and in the cycle of the rise
    env.write_ctrl(1'b1);
    void'(env.send_at(PORT_A, octets, round % 2 == 0 ? ready_cycle - 1 : ready_cycle));
    void'(env.send_at(PORT_B, octets, round % 2 == 0 ? ready_cycle : ready_cycle - 1));
    void'(env.send_at(PORT_I, interlink(source), round % 2 == 0 ? ready_cycle - 1 : ready_cycle));

    case (round)
      0: begin
        access_at(ready_cycle - 1, 1'b0, REG_STATUS, 32'h0, data, error);
        check(!error && data[0] == 1'b0, $sformatf("STATUS 0x%08h in the cycle before ready", data
              ));
        access_at(ready_cycle + 1, 1'b1, REG_TABLE_CMD, 32'h0001_0007, data, error);
        check(!error, "READ refused in the cycle after ready rose");
      end
      1: begin
        access_at(ready_cycle - 1, 1'b1, REG_TABLE_CMD, 32'h0001_0007, data, error);
        check(error, "READ accepted in the cycle before ready rose");
        access_at(ready_cycle + 1, 1'b0, REG_STATUS, 32'h0, data, error);
        check(!error && data[2:0] == 3'b001, $sformatf(
              "STATUS 0x%08h after a refused READ, expected READY only", data));
      end
      2: begin
        // The specification gives the cycle of the ready pin, not of STATUS.READY, so
        // the read in the cycle of the rise is printed and the next one checked
        access_at(ready_cycle, 1'b0, REG_STATUS, 32'h0, data, error);
        progress($sformatf("STATUS 0x%08h in the cycle in which ready rose", data));
        access_at(ready_cycle + 2, 1'b0, REG_STATUS, 32'h0, data, error);
        check(!error && data[0] == 1'b1, $sformatf("STATUS 0x%08h two cycles after ready", data));
      end
      3: begin
        access_at(ready_cycle, 1'b1, REG_TABLE_CMD, 32'h0001_0007, data, error);
        check(!error, "READ refused in the cycle in which ready rose");
        access_at(ready_cycle + 2, 1'b0, REG_STATUS, 32'h0, data, error);
        check(!error && data[2:0] == 3'b101, $sformatf(
              "STATUS 0x%08h just after a READ, expected READY and READ_BUSY", data));
      end
      4: begin
        env.write_ctrl(1'b0);
        access_at(ready_cycle - 1, 1'b1, REG_TABLE_CMD, 32'h0002_0000, data, error);
        check(error, "FLUSH accepted in the cycle before ready rose");
      end
      default: begin
        env.write_ctrl(1'b0);
        access_at(ready_cycle, 1'b1, REG_TABLE_CMD, 32'h0002_0000, data, error);
        check(!error, "FLUSH refused in the cycle in which ready rose");
        access_at(ready_cycle + 2, 1'b0, REG_STATUS, 32'h0, data, error);
        check(!error && data[2:0] == 3'b011, $sformatf(
              "STATUS 0x%08h just after a FLUSH, expected READY and FLUSH_BUSY", data));
      end
    endcase
    env.wait_verdicts();
    progress($sformatf("round %0d at the rise of ready checked", round));
  endtask

  task body();
    longint ready_cycle;
    longint slot;
    bit [31:0] data;
    bit [31:0] kept[NUM_COUNTERS];
    bit [31:0] words[4*NUM_WAYS];
    int buckets[$];

    env.reset(8);
    env.wait_ready();

    // A second reset in the middle of the initialization pass
    env.wait_cycles(500);
    release_reset(2, ready_cycle);
    env.host.read(REG_ID, data);
    check(data == BLOCK_ID, $sformatf("ID 0x%08h in the first cycle out of reset", data));
    env.wait_ready();
    progress("reset during the initialization pass, ready 1,026 cycles after the second");

    // Accesses and frames at the rise of ready, the last round leaving a flush running
    for (int round = 0; round < 6; round++) ready_edge(round);

    // Reset in the middle of the flush, then ENABLE accepted and no flush left behind
    env.wait_cycles(300);
    release_reset(3, ready_cycle);
    env.host.write(REG_CTRL, 32'h5, 0);
    env.host.write(REG_IRQ_ENABLE, 32'hF);
    env.wait_ready();
    expect_read(REG_STATUS, 32'h7, 32'h1, "STATUS after a reset that cut a flush");
    for (int i = 0; i < 8; i++) begin
      bit [47:0] source = node(60 + i);
      bit [ 9:0] target = 10'(1016 + i);
      buckets.push_back(int'(target));
      void'(env.send(PORT_A, hsr(source, dmp_hsr_seq_in_bucket(source, 6'(i), target))));
    end
    env.wait_cycles(1200);
    expect_read(REG_STATUS, 32'h7, 32'h1, "STATUS after the time the cut flush would have taken");
    expect_read(REG_IRQ_STATUS, 32'hF, 32'h0, "IRQ_STATUS after a reset that cut a flush");
    check(env.vif.irq === 1'b0, "irq high after a reset that cut a flush");
    foreach (buckets[i]) begin
      env.host.read_bucket(buckets[i], words);
      check(words[2][5:0] == 6'b100110, $sformatf(
            "bucket %0d way 0 flags %06b after the cut flush, expected 100110",
            buckets[i],
            words[2][5:0]
            ));
    end
    progress("reset during a flush leaves no flush running");

    // A SeqNr write cut by reset before its maintenance slot is lost
    env.disable_engine();
    env.wait_cycles(30);
    slot = env.slot_of(KIND_MAINT, env.cycle() + 20);
    env.wait_until(slot - 7);
    env.host.write(REG_SEQ_COUNTER, 32'h1234);
    check(env.host.last_access == slot - 6, "SEQ_COUNTER write not where it was placed");
    release_reset(4, ready_cycle);
    env.wait_ready();
    expect_read(REG_SEQ_COUNTER, 32'hFFFF_FFFF, 32'h0, "SEQ_COUNTER after a reset cut its write");
    for (int w = 0; w < 4 * NUM_WAYS; w++)
      expect_read(REG_TABLE_DATA + 12'(4 * w), 32'hFFFF_FFFF, 32'h0,
                  "TABLE_DATA after reset, before any read");
    expect_read(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS after reset");
    env.write_ctrl(1'b1);
    void'(env.send(PORT_I, interlink(node(70))));
    env.wait_verdicts();
    read_seq_counter(interlink_seq);
    check(interlink_seq == 16'h0001, $sformatf(
          "SEQ_COUNTER %04h after one frame from I, expected 0001", interlink_seq));
    progress("SeqNr write cut by reset checked");

    // Traffic, then every counter kept by COUNT_CLEAR writes that do not clear
    traffic_defaults();
    interlink_seq = 16'h0001;
    traffic(40);
    env.wait_verdicts();
    for (int c = 0; c < NUM_COUNTERS; c++) env.host.read(REG_COUNTERS + 12'(4 * c), kept[c]);
    env.host.write(REG_COUNT_CLEAR, 32'hFFFF_FFFE);
    env.host.write(REG_COUNT_CLEAR, 32'h1, 1, 4'h1);
    env.host.write(REG_COUNT_CLEAR, 32'h1, 1, 4'hE);
    for (int c = 0; c < NUM_COUNTERS; c++)
      expect_read(REG_COUNTERS + 12'(4 * c), 32'hFFFF_FFFF, kept[c], $sformatf(
                  "counter %0d after COUNT_CLEAR writes that must not clear", c));
    env.host.write(REG_COUNT_CLEAR, 32'h1);
    for (int c = 0; c < NUM_COUNTERS; c++)
      expect_read(REG_COUNTERS + 12'(4 * c), 32'hFFFF_FFFF, 32'h0, $sformatf(
                  "counter %0d after COUNT_CLEAR", c));
    progress("COUNT_CLEAR with bit 0 clear and with partial strobes changes nothing");

    // IRQ_STATUS bits cleared one at a time
    env.host.write(REG_TABLE_CMD, 32'h0001_0001);
    begin
      dmp_hsr_tap_job job;
      void'(env.send_at(PORT_I, interlink(node(71), 20), env.cycle() + 20));
      job = env.send_at(PORT_I, interlink(node(72), 20), env.cycle() + 30);
      job.break_tap_rule = 1'b1;
    end
    env.wait_verdicts();
    env.disable_engine();
    env.wait_cycles(30);
    env.host.flush_table();
    env.wait_cycles(40);
    expect_read(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'hE, "IRQ_STATUS with three events");
    env.host.write(REG_IRQ_STATUS, 32'h8);
    expect_read(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h6, "IRQ_STATUS after clearing READ_DONE");
    env.host.write(REG_IRQ_STATUS, 32'h2);
    expect_read(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h4, "IRQ_STATUS after clearing OVERRUN");
    env.host.write(REG_IRQ_STATUS, 32'h0);
    expect_read(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h4, "IRQ_STATUS after writing 0");
    env.host.write(REG_IRQ_STATUS, 32'h4);
    expect_read(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS after clearing FLUSH_DONE");
    progress("IRQ_STATUS bits cleared one at a time");

    // ENABLE set together with a new mode and cut-through while disabled
    env.host.write(REG_CTRL, 32'h0000_0003, 0);
    expect_read(REG_CTRL, 32'hFFFF_FFFF, 32'h3, "CTRL after enabling with a new mode");
    env.host.write(REG_CTRL, 32'h0000_0002, 0);
    env.host.write(REG_CTRL, 32'h0000_0005, 0);
    expect_read(REG_CTRL, 32'hFFFF_FFFF, 32'h5, "CTRL after enabling with HSR and cut-through");
    progress("ENABLE set with other fields changed in one write");

    // A one-cycle reset in mid traffic, an access in the first cycle after it
    fork
      traffic(40);
    join_none
    env.wait_cycles(700);
    progress("one-cycle reset with traffic running");
    release_reset(1, ready_cycle);
    env.host.write(REG_OPTIONS, 32'h0000_0013, 0);
    expect_read(REG_OPTIONS, 32'hFFFF_FFFF, 32'h13, "OPTIONS written in the first cycle");
    stop_traffic = 1'b1;
    while (traffic_running) env.wait_cycles(1);
    foreach (env.taps[p]) env.taps[p].flush(1'b0);
    env.wait_ready();
    expect_read(REG_CTRL, 32'hFFFF_FFFF, 32'h4, "CTRL after reset");
    for (int c = 0; c < NUM_COUNTERS; c++)
      expect_read(REG_COUNTERS + 12'(4 * c), 32'hFFFF_FFFF, 32'h0, $sformatf(
                  "counter %0d after reset", c));
    env.configure(1'b0);
    read_seq_counter(interlink_seq);
    stop_traffic = 1'b0;
    traffic(30);
    env.wait_verdicts();
    env.check_table(16);
  endtask
endclass
