// Reset with beats in the tap input register

class top_reset_held_beats extends dmp_top_test;
  localparam int SUBS = NUM_PORTS;
  localparam int LONG_OCTETS = 200;

  longint verdict_cycles[NUM_PORTS][$];
  int verdict_reasons[NUM_PORTS][$];
  int rounds;

  function new(dmp_env env);
    super.new(env);
  endfunction

  // Record every verdict at the ports, straight from the interface
  task watch();
    forever begin
      @(negedge env.vif.clk);
      #2;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (env.vif.verdict_valid[p] === 1'b1) begin
          verdict_cycles[p].push_back(env.vif.cycle);
          verdict_reasons[p].push_back(int'(env.vif.verdict_reason[p]));
        end
      end
    end
  endtask

  function void error(string text);
    dmp_report::error(env.vif.cycle, $sformatf("round %0d: %s", rounds, text));
  endfunction

  function void expect_cycle(string what, longint seen, longint expected);
    if (seen != expected)
      error($sformatf("%s in cycle %0d, planned for %0d", what, seen, expected));
  endfunction

  // One-beat frame of two octets, or of one octet with tkeep 2'b01
  function octets_t runt(int length);
    octets_t octets;
    for (int i = 0; i < length; i++) octets.push_back(8'($urandom));
    return octets;
  endfunction

  // Frames of the block's own subscriptions, so that every port works again
  task refill();
    env.host.clear_shadow();
    for (int sub = 0; sub < SUBS; sub++) env.host.insert(subscription_key(sub), sub);
    for (int p = 0; p < NUM_PORTS; p++)
      void'(env.send(p, goose(subscription_key(p), 32'd1, 32'(rounds), 32'(p + 1))));
    env.wait_verdicts();
  endtask

  // A frame on every port in or up to the last cycle before rst_n falls
  task round(int length, bit streaming);
    longint fall;
    longint rise;
    longint ready_cycle;
    longint late_cycle;
    bit [31:0] data;
    bit slverr;
    dmp_tap_job last_beats[NUM_PORTS];
    dmp_tap_job at_ready[NUM_PORTS];
    dmp_tap_job out_of_reset;
    dmp_tap_job in_sync[2];
    int accepted_before;
    string mode = streaming ? "streaming through reset" : "idle in reset";

    rounds++;
    env.reader.enabled = 1'b0;
    while (env.reader.polling) env.wait_cycles(1);
    env.wait_verdicts();
    fall = env.vif.cycle + 200;
    rise = fall + length;

    // Beats in the last cycle before reset: whole frames, runts, a first beat, middle beats
    last_beats[0] = env.send_tlast_at(0, goose(subscription_key(0), 32'd2, 32'd1, 32'd1), fall - 1);
    last_beats[1] = env.send_tlast_at(1, runt(2), fall - 1);
    last_beats[2] = env.send_tlast_at(2, runt(1), fall - 1);
    last_beats[3] = env.send_tlast_at(3, goose(subscription_key(3), 32'd2, 32'd1, 32'd4), fall - 2);
    last_beats[4] = env.send(4, goose(subscription_key(4), 32'd2, 32'd1, 32'd5), fall - 1);
    for (int p = 5; p < NUM_PORTS; p++)
      last_beats[p] = env.send(p, non_goose(LONG_OCTETS), fall - 20 - 3 * p);
    if (!streaming) for (int p = 4; p < NUM_PORTS; p++) last_beats[p].cut_cycle = fall;

    // Streaming taps also end frames in the two synchronizer cycles
    if (streaming) begin
      in_sync[0] = env.send_tlast_at(2, runt(2), rise);
      in_sync[1] = env.send_tlast_at(3, runt(2), rise + 1);
    end

    env.wait_until(fall);
    $display("[%0d] round %0d: rst_n low for %0d cycles, taps %s", env.vif.cycle, rounds, length,
             mode);
    env.reset(length);
    expect_cycle("rst_n rise", env.vif.cycle, rise);
    accepted_before = env.model.frames_accepted;

    // A frame in the first cycle the taps are heard, and an access as soon as transfers complete
    out_of_reset =
        env.send(1, goose(subscription_key(1), 32'd2, 32'd2, 32'd2), rise + RESET_SYNC_CYCLES);
    if (rounds % 2 == 0) env.host.access(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
    else env.host.access(1'b1, REG_INT_ENABLE, 32'h1F, 4'hF, data, slverr);
    expect_cycle("first completed access", env.host.last_access, rise + RESET_SYNC_CYCLES);
    if (slverr) error("first access out of reset gave pslverr");
    if (rounds % 2 == 0 && data != ID_VALUE)
      error($sformatf("ID reads 0x%08h in the first access out of reset", data));
    if (rounds % 2 != 0) begin
      env.host.read(REG_INT_ENABLE, data);
      if (data != 32'h1F) error($sformatf("INT_ENABLE reads 0x%08h after its first write", data));
      env.host.write(REG_INT_ENABLE, 32'h0);
    end

    // Frames one cycle before and in the cycle ready rises
    ready_cycle = rise + RESET_SYNC_CYCLES + INIT_CYCLES;
    late_cycle  = ready_cycle - 1;
    for (int p = 0; p < NUM_PORTS - 1; p++) begin
      if (p % 2 == 0)
        at_ready[p] = env.send(
            p, goose(subscription_key(p), 32'd3, 32'd1, 32'(p + 1)), ready_cycle
        );
      else at_ready[p] = env.send(p, non_goose(60), ready_cycle);
    end
    at_ready[NUM_PORTS-1] = env.send(NUM_PORTS - 1, non_goose(60), late_cycle);
    env.wait_ready();
    env.wait_verdicts();
    env.wait_cycles(VERDICT_LATENCY + 8);
    expect_cycle("ready", env.model.c_ready, ready_cycle);

    // Beats placed as planned
    for (int p = 0; p < 3; p++)
      expect_cycle($sformatf("port %0d tlast", p), last_beats[p].tlast_cycle, fall - 1);
    expect_cycle("port 3 tlast", last_beats[3].tlast_cycle, fall - 2);
    expect_cycle("port 4 first beat", last_beats[4].first_cycle, fall - 1);
    if (streaming) begin
      expect_cycle("port 2 tlast in the synchronizer", in_sync[0].tlast_cycle, rise);
      expect_cycle("port 3 tlast in the synchronizer", in_sync[1].tlast_cycle, rise + 1);
    end
    expect_cycle("first beat out of reset", out_of_reset.first_cycle, rise + RESET_SYNC_CYCLES);
    for (int p = 0; p < NUM_PORTS; p++)
      expect_cycle($sformatf("port %0d first beat around ready", p), at_ready[p].first_cycle,
                   p == NUM_PORTS - 1 ? late_cycle : ready_cycle);

    // Exactly one verdict at L for the frames at ready, none for anything before
    for (int p = 0; p < NUM_PORTS; p++) begin
      int expected_count = p == NUM_PORTS - 1 ? 0 : 1;
      int expected_reason = p % 2 == 0 ? REASON_UNMATCHED : REASON_NON_GOOSE;
      while (verdict_cycles[p].size() != 0 && verdict_cycles[p][0] < fall) begin
        void'(verdict_cycles[p].pop_front());
        void'(verdict_reasons[p].pop_front());
      end
      if (verdict_cycles[p].size() != expected_count) begin
        error($sformatf(
              "port %0d: %0d verdicts after the reset, expected %0d",
              p,
              verdict_cycles[p].size(),
              expected_count
              ));
        foreach (verdict_cycles[p][i])
        $display(
            "[%0d] round %0d: port %0d verdict in cycle %0d reason %s",
            env.vif.cycle,
            rounds,
            p,
            verdict_cycles[p][i],
            reason_name(
                verdict_reasons[p][i]
            )
        );
      end else if (expected_count == 1) begin
        expect_cycle($sformatf("port %0d verdict", p), verdict_cycles[p][0],
                     at_ready[p].tlast_cycle + VERDICT_LATENCY);
        if (verdict_reasons[p][0] != expected_reason)
          error($sformatf(
                "port %0d: reason %s, expected %s",
                p,
                reason_name(
                    verdict_reasons[p][0]
                ),
                reason_name(
                    expected_reason
                )
                ));
      end
      verdict_cycles[p].delete();
      verdict_reasons[p].delete();
    end
    if (env.model.frames_accepted - accepted_before != NUM_PORTS - 1)
      error($sformatf(
            "the model accepted %0d frames after the reset, expected %0d",
            env.model.frames_accepted - accepted_before,
            NUM_PORTS - 1
            ));

    // Counters show only the frames at ready
    env.wait_cycles(30);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host.read(REG_PORT_VERDICT_COUNT + 12'(4 * p), data);
      if (data != (p == NUM_PORTS - 1 ? 0 : 1))
        error($sformatf("PORT_VERDICT_COUNT[%0d] reads %0d", p, data));
      env.host.read(REG_PORT_OVERRUN_COUNT + 12'(4 * p), data);
      if (data != 0) error($sformatf("PORT_OVERRUN_COUNT[%0d] reads %0d", p, data));
    end
    $display("[%0d] round %0d: no verdict from before the reset, one at L for each frame at ready",
             env.vif.cycle, rounds);
    refill();
    env.reader.enabled = 1'b1;
  endtask

  task body();
    int lengths[4] = '{1, 2, 3, 8};
    env.reset(10);
    env.wait_ready();
    for (int sub = 0; sub < SUBS; sub++)
      env.add_subscription(subscription_key(sub), sub, 32'(sub + 1));
    fork
      watch();
    join_none
    refill();
    env.reader.enabled = 1'b1;
    foreach (lengths[i]) begin
      round(lengths[i], 1'b0);
      round(lengths[i], 1'b1);
    end
  endtask
endclass
