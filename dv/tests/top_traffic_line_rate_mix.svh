// Mixed frame sizes and kinds back to back on all eight ports

class top_traffic_line_rate_mix extends dmp_top_test;
  localparam int SUBS = 64;
  localparam int SYNC_ROUNDS = 40;
  localparam int MIX_FRAMES = 3200;

  bit [31:0] st[SUBS];
  bit [31:0] sq[SUBS];
  bit [31:0] conf_rev[SUBS];
  bit [31:0] tal[SUBS];
  bit sim_mode[SUBS];

  // Tap timeline of each port
  longint last_tlast[NUM_PORTS];
  longint last_accepted[NUM_PORTS];
  longint busy_cycles[NUM_PORTS];
  int queued[NUM_PORTS];
  int overruns[NUM_PORTS];
  int kinds[string];

  // Verdicts that leave in one cycle
  int crowded_cycles;
  int full_cycles;

  function new(dmp_env env);
    super.new(env);
  endfunction

  static function bit [31:0] next_count(bit [31:0] value);
    return (value == 32'hFFFF_FFFF) ? 32'd1 : value + 32'd1;
  endfunction

  // Count the cycles with verdicts on several ports at once
  task verdict_watch();
    forever begin
      @(negedge env.vif.clk);
      #1;
      if ($countones(env.vif.verdict_valid) >= 2) crowded_cycles++;
      if (env.vif.verdict_valid == 8'hFF) full_cycles++;
    end
  endtask

  // Queue a gap-free frame with its tlast in a chosen cycle and keep the tap timeline
  function dmp_tap_job queue_at(int port, octets_t octets, longint tlast);
    dmp_tap_job job = env.send_tlast_at(port, octets, tlast);
    if (job.start_cycle <= last_tlast[port] || job.start_cycle <= env.vif.cycle)
      dmp_report::error(env.vif.cycle, $sformatf("port %0d frame overlaps the previous one", port));
    if (tlast - last_accepted[port] < TAP_RULE_CYCLES) overruns[port]++;
    else last_accepted[port] = tlast;
    last_tlast[port] = tlast;
    busy_cycles[port] += job.beats();
    queued[port]++;
    return job;
  endfunction

  // A frame of a random kind and size
  function octets_t make_frame(output string kind, output int tuser_beat, output int keep_beat);
    dmp_goose_frame frame;
    octets_t octets;
    int sub = $urandom_range(0, SUBS - 1);
    int roll = $urandom_range(0, 99);

    tuser_beat = -1;
    keep_beat = -1;
    frame = goose_frame(subscription_key(sub), st[sub], sq[sub], conf_rev[sub], tal[sub]);
    frame.has_simulation = sim_mode[sub] || $urandom_range(0, 3) == 0;
    frame.simulation = sim_mode[sub];
    frame.has_go_id = $urandom_range(0, 1);
    frame.fcs_octets = ($urandom_range(0, 1) == 0) ? 4 : 0;
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: frame.all_data_octets = $urandom_range(0, 40);
      4, 5, 6: frame.all_data_octets = $urandom_range(40, 400);
      7, 8: frame.all_data_octets = $urandom_range(400, 1450);
      default: frame.all_data_octets = ($urandom_range(0, 19) == 0) ? 8900 : $urandom_range(0, 9);
    endcase

    if (roll < 28) begin
      kind = "retransmission";
      sq[sub] = next_count(sq[sub]);
      frame.sq_num = sq[sub];
    end else if (roll < 40) begin
      kind = "new event";
      st[sub] = next_count(st[sub]);
      sq[sub] = 0;
      frame.st_num = st[sub];
      frame.sq_num = 0;
    end else if (roll < 44) begin
      kind = "missed";
      st[sub] += $urandom_range(2, 5);
      sq[sub] = 0;
      frame.st_num = st[sub];
      frame.sq_num = 0;
    end else if (roll < 50) kind = "duplicate";
    else if (roll < 56) begin
      kind = "stale";
      if ($urandom_range(0, 1) == 0) frame.st_num = st[sub] - 1;
      else frame.sq_num = sq[sub] - 1;
    end else if (roll < 64) begin
      kind = "malformed";
      frame.add_fault(fault_e'($urandom_range(0, FAULT_COUNT - 1)));
    end else if (roll < 69) begin
      kind = "non-GOOSE";
      frame.ether_type = ($urandom_range(0, 1) == 0) ? 16'h0800 : 16'h88BA;
    end else if (roll < 74) begin
      kind = "MAC error";
      tuser_beat = 1 << 30;
    end else if (roll < 79) begin
      kind = "unmatched";
      frame.appid = frame.appid ^ 16'(1 << $urandom_range(0, 15));
    end else if (roll < 82) begin
      kind = "simulation";
      frame.has_simulation = 1'b1;
      frame.simulation = !sim_mode[sub];
    end else if (roll < 85) begin
      kind = "confRev";
      frame.conf_rev = conf_rev[sub] ^ 32'h8000_0000;
    end else if (roll < 88) begin
      kind = "ndsCom";
      frame.has_ndscom = 1'b1;
      frame.ndscom = 1'b1;
    end else begin
      kind = "runt";
      frame.pad_to = 0;
      frame.fcs_octets = 0;
      frame.truncate_to = $urandom_range(1, 17);
    end
    kinds[kind]++;
    octets = frame.octets();
    if (tuser_beat > 0) begin
      if ($urandom_range(0, 1) == 0) tuser_beat = $urandom_range(0, (octets.size() + 1) / 2 - 1);
      else begin
        tuser_beat = -1;
        keep_beat  = $urandom_range(0, (octets.size() + 1) / 2 - 1);
      end
    end
    return octets;
  endfunction

  // Same-size frames with one tlast cycle on every port, one subscription per round
  task synchronized_rounds();
    longint tlast = env.vif.cycle + 100;
    int sub;
    octets_t octets;
    for (int round = 0; round < SYNC_ROUNDS; round++) begin
      sub = round % SUBS;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p == 0 || round % 4 == 0) sq[sub] = next_count(sq[sub]);
        octets = goose64(subscription_key(sub), st[sub], sq[sub], conf_rev[sub]);
        if (octets.size() > 96)
          dmp_report::error(env.vif.cycle, $sformatf(
                            "%0d-octet frame in a 48-cycle round", octets.size()));
        void'(queue_at(p, octets, tlast));
      end
      tlast += 48 + ((round % 3 == 0) ? TAP_RULE_CYCLES : 0);
    end
    env.wait_verdicts();
    if (full_cycles < SYNC_ROUNDS)
      dmp_report::error(
          env.vif.cycle, $sformatf(
          "%0d cycles with a verdict on every port, expected %0d", full_cycles, SYNC_ROUNDS));
    $display("[%0d] %0d rounds of eight frames with one tlast cycle checked", env.vif.cycle,
             SYNC_ROUNDS);
  endtask

  // Random sizes back to back, runts at or inside the tap-rule limit, actions changing
  task mixed_traffic();
    octets_t octets;
    string kind;
    int tuser_beat;
    int keep_beat;
    int port;
    int beats;
    longint tlast;
    longint first_cycle = env.vif.cycle + 60;
    dmp_tap_job job;

    foreach (last_tlast[p]) if (last_tlast[p] < first_cycle) last_tlast[p] = first_cycle;
    for (int i = 0; i < MIX_FRAMES; i++) begin
      // The port whose tap is free first
      port = 0;
      for (int p = 1; p < NUM_PORTS; p++) if (last_tlast[p] < last_tlast[port]) port = p;
      octets = make_frame(kind, tuser_beat, keep_beat);
      beats  = (octets.size() + 1) / 2;
      tlast  = last_tlast[port] + beats;

      // Runts go at the tap-rule limit, or one to eight cycles early now and then
      if (tlast < last_accepted[port] + TAP_RULE_CYCLES) begin
        if ($urandom_range(0, 4) != 0) tlast = last_accepted[port] + TAP_RULE_CYCLES;
        else kinds["tap-rule overrun"]++;
      end

      // Keep the queue a few frames ahead of the taps
      while (tlast - beats > env.vif.cycle + 400) env.wait_cycles(1);
      job = queue_at(port, octets, tlast);
      job.tuser_beat = tuser_beat;
      if (keep_beat >= 0) begin
        job.bad_keep_beat = keep_beat;
        job.bad_keep = 2'($urandom_range(0, 2));
      end

      // Time of day a little off the nominal rate, and new actions now and then
      if (i % 400 == 399) begin
        env.ptp.ps_per_cycle = 12500 + $urandom_range(0, 40) - 20;
        env.host.write(REG_ACTION_0, $urandom);
        env.host.write(REG_ACTION_1, $urandom);
        $display("[%0d] %0d mixed frames queued, %0d ps per cycle", env.vif.cycle, i + 1,
                 env.ptp.ps_per_cycle);
      end
    end
    env.wait_verdicts();
  endtask

  task body();
    bit [31:0] data;
    longint start;
    longint total_busy;

    env.reset(10);
    env.wait_ready();
    fork
      verdict_watch();
    join_none
    env.reader.enabled = 1'b1;
    env.host.write(REG_INT_ENABLE, 32'h1F);
    for (int sub = 0; sub < SUBS; sub++) begin
      st[sub] = ($urandom_range(0, 7) == 0) ? 32'hFFFF_FFFF - $urandom_range(0, 2) :
          $urandom_range(1, 100);
      sq[sub] = ($urandom_range(0, 7) == 0) ? 32'hFFFF_FFFF - $urandom_range(0, 2) :
          $urandom_range(0, 100);
      conf_rev[sub] = $urandom_range(1, 3);
      tal[sub] = ($urandom_range(0, 4) == 0) ? 32'd0 : $urandom_range(1, 3);
      sim_mode[sub] = $urandom_range(0, 9) == 0;
      env.add_subscription(subscription_key(sub), sub, conf_rev[sub], sim_mode[sub], $urandom_range(
                           0, 5) != 0);
    end
    foreach (last_tlast[p]) begin
      last_tlast[p] = -100;
      last_accepted[p] = -100;
    end
    $display("[%0d] %0d subscriptions programmed", env.vif.cycle, SUBS);

    synchronized_rounds();
    start = env.vif.cycle;
    foreach (busy_cycles[p]) busy_cycles[p] = 0;
    mixed_traffic();

    // Every tap busy for most of the mixed phase
    for (int p = 0; p < NUM_PORTS; p++) begin
      total_busy += busy_cycles[p];
      if (busy_cycles[p] * 100 < (env.vif.cycle - start) * 80)
        dmp_report::error(
            env.vif.cycle, $sformatf(
            "port %0d busy %0d of %0d cycles", p, busy_cycles[p], env.vif.cycle - start));
    end
    $display("MEASURE tap_busy_percent=%0d",
             total_busy * 100 / ((env.vif.cycle - start) * NUM_PORTS));

    // One verdict per accepted frame on every port, and the overrun counters
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (env.scoreboard.port_checked[p] != queued[p] - overruns[p])
        dmp_report::error(env.vif.cycle, $sformatf(
                          "port %0d: %0d verdicts for %0d frames and %0d tap-rule overruns",
                          p,
                          env.scoreboard.port_checked[p],
                          queued[p],
                          overruns[p]
                          ));
    end
    read_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host.read(REG_PORT_OVERRUN_COUNT + 12'(4 * p), data);
      if (data != 32'(overruns[p]))
        dmp_report::error(env.vif.cycle, $sformatf(
                          "port %0d: PORT_OVERRUN_COUNT %0d, expected %0d", p, data, overruns[p]));
      env.host.read(REG_PORT_VERDICT_COUNT + 12'(4 * p), data);
      if (data != 32'(queued[p] - overruns[p]))
        dmp_report::error(
            env.vif.cycle, $sformatf(
            "port %0d: PORT_VERDICT_COUNT %0d, expected %0d", p, data, queued[p] - overruns[p]));
    end
    foreach (kinds[kind]) $display("[%0d] sent %0d %s", env.vif.cycle, kinds[kind], kind);
    $display("[%0d] %0d cycles with verdicts on two or more ports, %0d on all eight",
             env.vif.cycle, crowded_cycles, full_cycles);
  endtask
endclass
