// Reset in mid-traffic and accesses right after it

class top_reset_mid_traffic extends dmp_top_test;
  localparam int SUBS = 12;
  localparam int LAPSE_SUB = 40;

  bit running;
  bit [31:0] sq[SUBS];

  function new(dmp_env env);
    super.new(env);
  endfunction

  task traffic();
    int sub;
    while (running) begin
      for (int p = 0; p < NUM_PORTS - 1; p++) begin
        if (env.taps[p].jobs.size() == 0) begin
          sub = $urandom_range(0, SUBS - 1);
          sq[sub]++;
          void'(env.send(p, goose(subscription_key(sub), 32'd1, sq[sub], 32'(sub))));
        end
      end
      env.wait_cycles($urandom_range(1, 8));
    end
  endtask

  // Read one register and compare it with the expected value and with the model
  task expect_read(bit [11:0] offset, bit [31:0] expected, string what);
    bit [31:0] data;
    env.host.read(offset, data);
    if (data != expected)
      dmp_report::error(env.host.last_access, $sformatf(
                        "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, offset, data, expected));
    if (env.scoreboard.predicted_addr != offset || env.scoreboard.predicted_known != '1)
      dmp_report::error(env.host.last_access, $sformatf(
                        "%s: the model gives no prediction for 0x%03h", what, offset));
    else if (env.scoreboard.predicted_value != expected)
      dmp_report::error(env.host.last_access, $sformatf(
                        "%s: the model predicts 0x%08h at 0x%03h, the test 0x%08h",
                        what,
                        env.scoreboard.predicted_value,
                        offset,
                        expected
                        ));
  endtask

  // Release rst_n and return in the first cycle with rst_n high
  task pulse_reset(int cycles);
    env.reset(cycles);
    $display("[%0d] rst_n released", env.vif.cycle);
  endtask

  task body();
    bit [31:0] data;
    bit [31:0] head;
    longint visit;
    octets_t octets;
    dmp_tap_job lapse;
    bit error;
    longint rise;
    longint ready_cycle;
    dmp_tap_job early;
    dmp_tap_job at_ready;
    dmp_tap_job before_ready;

    env.reset(10);
    env.wait_ready();
    for (int sub = 0; sub < SUBS; sub++) env.add_subscription(subscription_key(sub), sub, 32'(sub));
    env.reader.enabled = 1'b1;

    // Traffic, a pending command, then reset in the middle of frames
    running = 1'b1;
    fork
      traffic();
    join_none
    env.wait_cycles(300 + $urandom_range(0, 40));
    env.reader.enabled = 1'b0;
    while (env.reader.polling) env.wait_cycles(1);
    env.host.write(REG_CMD_SUB_ID, 32'd3);
    env.host.write(REG_CMD, OP_STATE_READ);
    env.wait_cycles(2);
    $display("[%0d] reset asserted with frames in flight and a command pending", env.vif.cycle);
    pulse_reset(6);
    rise  = env.vif.cycle;

    // A frame and an access in the first cycle out of reset, the frame ignored
    early = env.send(7, goose(subscription_key(1), 32'd1, 32'd1, 32'd1), rise + RESET_SYNC_CYCLES);
    env.wait_cycles(1);
    env.host.access(1'b0, REG_ID, 0, 0, data, error);
    if (env.host.last_access != rise + RESET_SYNC_CYCLES)
      dmp_report::error(
          env.vif.cycle, $sformatf(
          "first access completed at %0d, rst_n rose at %0d", env.host.last_access, rise));
    env.host.write(REG_INT_ENABLE, 32'h1F);
    env.host.read(REG_INT_ENABLE, data);

    // Frames around the cycle ready is expected to rise
    running = 1'b0;
    env.wait_taps_idle();
    ready_cycle = rise + RESET_SYNC_CYCLES + INIT_CYCLES;
    before_ready = env.send(4, goose(subscription_key(2), 32'd1, 32'd1, 32'd2), ready_cycle - 1);
    at_ready = env.send(5, goose(subscription_key(2), 32'd1, 32'd1, 32'd2), ready_cycle);

    // A staging write in the last cycle before ready gets pslverr
    env.wait_until(ready_cycle - 2);
    env.host.access(1'b1, REG_CMD_SUB_ID, 32'd7, 4'hF, data, error);
    env.wait_ready();
    env.wait_verdicts();
    if (early.first_cycle != rise + RESET_SYNC_CYCLES || at_ready.first_cycle != ready_cycle ||
        before_ready.first_cycle != ready_cycle - 1)
      dmp_report::error(env.vif.cycle, "frames around ready were not placed as planned");

    // Config words survive reset, so entries alone bring the subscriptions back
    env.host.clear_shadow();
    for (int sub = 0; sub < SUBS; sub++) env.host.insert(subscription_key(sub), sub);
    env.reader.enabled = 1'b1;
    running = 1'b1;
    fork
      traffic();
    join_none
    env.wait_cycles(400);

    // A one-cycle reset pulse, then a command written in the cycle ready rises
    env.reader.enabled = 1'b0;
    running = 1'b0;
    while (env.reader.polling) env.wait_cycles(1);
    env.wait_cycles(3);
    $display("[%0d] one-cycle reset pulse", env.vif.cycle);
    pulse_reset(1);
    rise = env.vif.cycle;
    ready_cycle = rise + RESET_SYNC_CYCLES + INIT_CYCLES;
    env.wait_taps_idle();
    env.wait_until(ready_cycle - 1);
    env.host.access(1'b1, REG_CMD, OP_STATE_READ, 4'hF, data, error);
    if (env.host.last_access != ready_cycle)
      dmp_report::error(env.vif.cycle, "command write missed the cycle ready rises");
    env.wait_cycles(30);
    env.host.read_results(REG_RESULT_KEY_DA_LO, REG_RESULT_DEADLINE_HI);
    env.used_subs.delete();
    for (int sub = 0; sub < SUBS; sub++) env.host.insert(subscription_key(sub), sub);
    for (int sub = 0; sub < SUBS; sub++) begin
      void'(env.send(sub % NUM_PORTS, goose(subscription_key(sub), 32'd1, 32'd1, 32'(sub))));
      env.used_subs[sub] = 1'b1;
    end
    env.reader.enabled = 1'b1;
    env.wait_verdicts();

    // A TAL-0 subscription lapses while the reader is stalled, then reset with its record queued
    env.reader.drain(env.model);
    env.reader.stalled = 1'b1;
    while (env.reader.polling) env.wait_cycles(1);
    env.add_subscription(subscription_key(LAPSE_SUB), LAPSE_SUB, 32'(LAPSE_SUB));
    octets = goose(subscription_key(LAPSE_SUB), 32'd1, 32'd0, 32'(LAPSE_SUB), 32'd0);
    lapse  = env.send(LAPSE_SUB % NUM_PORTS, octets, env.vif.cycle + 10);
    env.wait_verdicts();
    visit = next_visit(LAPSE_SUB, lapse.tlast_cycle + 100);
    env.wait_until(visit + 10);
    expect_read(REG_QUEUE_LEVEL, 32'd1, "record before reset");
    head = {1'b1, 13'h0, SOURCE_SWEEPER, RECORD_ALARM, 6'h0, 10'(LAPSE_SUB)};
    expect_read(REG_QUEUE_HEAD_INFO, head, "record before reset");
    $display("[%0d] reset asserted with a record in the queue", env.vif.cycle);
    pulse_reset(4);
    env.wait_ready();

    // The queue comes out of reset empty
    expect_read(REG_QUEUE_LEVEL, 32'h0, "queue after reset");
    expect_read(REG_QUEUE_HEAD_INFO, 32'h0, "queue after reset");
    expect_read(REG_QUEUE_HEAD_TS_LO, 32'h0, "queue after reset");
    expect_read(REG_QUEUE_HEAD_TS_HI, 32'h0, "queue after reset");
    expect_read(REG_QUEUE_DROP_COUNT, 32'h0, "queue after reset");
    env.reader.stalled = 1'b0;
  endtask
endclass
