// All ports at line rate with table programming

class top_line_rate extends dmp_top_test;
  function new(dmp_env env);
    super.new(env);
  endfunction

  // Latency figures of one phase
  task measure(string phase, int checked_before);
    if (env.scoreboard.verdicts_checked == checked_before)
      dmp_report::error(env.vif.cycle, $sformatf("no verdict to measure in phase %s", phase));
    else
      $display(
          "MEASURE phase=%s latency_min=%0d latency_max=%0d variation=%0d frames=%0d",
          phase,
          env.scoreboard.latency_min,
          env.scoreboard.latency_max,
          env.scoreboard.latency_max - env.scoreboard.latency_min,
          env.scoreboard.verdicts_checked - checked_before
      );
    env.scoreboard.latency_min = 1 << 30;
    env.scoreboard.latency_max = -1;
  endtask

  // Host traffic while the taps are busy
  task program_more(int first, int count);
    for (int sub = first; sub < first + count; sub++) begin
      env.add_subscription(subscription_key(sub), sub, 32'(sub + 100));
      env.host.lookup(subscription_key(sub - first));
      env.host.state_read(sub - first);
    end
  endtask

  task body();
    bit [31:0] st[int];
    bit [31:0] sq[int];
    int checked;
    int frames_per_port = 120;
    int sub;
    octets_t octets;
    dmp_tap_job job;

    env.reset(10);
    env.wait_ready();
    for (sub = 0; sub < 32; sub++) env.add_subscription(subscription_key(sub), sub, 32'(sub + 100));
    $display("[%0d] 32 subscriptions programmed", env.vif.cycle);
    env.reader.enabled = 1'b1;

    // Back-to-back 64-octet GOOSE frames on all ports
    checked = env.scoreboard.verdicts_checked;
    env.scoreboard.latency_min = 1 << 30;
    env.scoreboard.latency_max = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < frames_per_port; i++) begin
        // Each port has its own subscriptions, with a new event every tenth frame
        sub = p * 4 + i % 4;
        if (!st.exists(sub)) begin
          st[sub] = 1;
          sq[sub] = 0;
        end else if (i % 10 == 0) begin
          st[sub]++;
          sq[sub] = 0;
        end else sq[sub]++;
        octets = goose64(subscription_key(sub), st[sub], sq[sub], 32'(sub + 100));
        if (octets.size() != 64) dmp_report::error(env.vif.cycle, "frame is not 64 octets");
        void'(env.send(p, octets));
      end
    end
    $display("[%0d] %0d 64-octet frames queued on every port", env.vif.cycle, frames_per_port);
    program_more(32, 16);
    env.wait_verdicts();
    measure("64_octet", checked);

    // Frames at the 9-cycle tap-rule limit with the host programming the table
    checked = env.scoreboard.verdicts_checked;
    env.host.commands = 0;
    env.host.latency_min = 1 << 30;
    env.host.latency_max = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 600; i++) begin
        case (i % 3)
          0: octets = goose(subscription_key(p), 32'd1, 32'd1, 32'd100);
          1: octets = non_goose(18);
          default: octets = non_goose(17);
        endcase
        while (octets.size() > 18) void'(octets.pop_back());
        void'(env.send(p, octets));
      end
    end
    $display("[%0d] 600 nine-beat frames queued on every port", env.vif.cycle);
    program_more(48, 24);
    $display("MEASURE cmd_latency_min=%0d cmd_latency_max=%0d commands=%0d", env.host.latency_min,
             env.host.latency_max, env.host.commands);
    env.wait_verdicts();
    measure("tap_rule_limit", checked);

    // One frame per port eight cycles after the previous tlast breaks the tap rule
    for (int p = 0; p < NUM_PORTS; p++) begin
      job = env.send(p, non_goose(18), env.vif.cycle + 20 + p);
      void'(env.send(p, non_goose(16)));
    end
    env.wait_verdicts();
    if (env.model.frames_overrun != NUM_PORTS)
      dmp_report::error(
          env.vif.cycle, $sformatf(
          "%0d frames broke the tap rule, %0d planned", env.model.frames_overrun, NUM_PORTS));
    read_counters();
  endtask
endclass
