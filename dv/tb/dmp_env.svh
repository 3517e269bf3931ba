// Test environment

class dmp_queue_reader;
  virtual dmp_tb_if vif;
  dmp_host host;
  dmp_scoreboard scoreboard;
  bit enabled;
  bit stalled;
  int interval;
  int records_read;
  bit polling;

  function new(virtual dmp_tb_if vif, dmp_host host, dmp_scoreboard scoreboard);
    this.vif = vif;
    this.host = host;
    this.scoreboard = scoreboard;
    interval = 16;
  endfunction

  // Read and pop the head record if there is one
  task poll(output bit got);
    bit [31:0] info;
    bit [31:0] low;
    bit [31:0] high;
    polling = 1'b1;
    host.read(REG_QUEUE_HEAD_INFO, info);
    got = info[31];
    if (got) begin
      host.read(REG_QUEUE_HEAD_TS_LO, low);
      host.read(REG_QUEUE_HEAD_TS_HI, high);
      scoreboard.check_record(host.last_access, info, {high, low});
      host.write(REG_QUEUE_POP, 32'h1);
      records_read++;
    end
    polling = 1'b0;
  endtask

  task run();
    bit got;
    forever begin
      if (enabled && !stalled && vif.rst_n) begin
        poll(got);
        if (!got) repeat (interval) @(negedge vif.clk);
      end else @(negedge vif.clk);
    end
  endtask

  // Read until the model holds nothing and the block shows nothing
  task drain(dmp_ref_model model);
    bit got;
    int empty_polls = 0;
    int guard = 0;
    while (empty_polls < 2 && guard < 10000) begin
      poll(got);
      guard++;
      if (got) empty_polls = 0;
      else if (model.head_index >= model.records.size()) empty_polls++;
    end
  endtask
endclass

class dmp_env;
  virtual dmp_tb_if vif;
  dmp_ref_model model;
  dmp_scoreboard scoreboard;
  dmp_ptp_model ptp;
  dmp_tap_driver taps[NUM_PORTS];
  dmp_host host;
  dmp_queue_reader reader;
  longint max_cycles;
  bit used_subs[int];
  string test_name;
  bit finished;

  function new(virtual dmp_tb_if vif, string test_name);
    longint unsigned start_ns;
    this.vif = vif;
    this.test_name = test_name;
    model = new();
    scoreboard = new(model);
    start_ns = 64'd1_790_000_000_000_000_000 + 64'($urandom) * 64'd1000;
    void'($value$plusargs("TOD_START=%d", start_ns));
    ptp = new(start_ns);
    for (int p = 0; p < NUM_PORTS; p++) taps[p] = new(vif, p);
    host = new(vif);
    reader = new(vif, host, scoreboard);
    max_cycles = 2_000_000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
  endfunction

  function void idle_inputs();
    vif.rst_n = 1'b0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
    vif.tod_ns = ptp.tod_ns;
    for (int p = 0; p < NUM_PORTS; p++) taps[p].idle();
    for (int p = 0; p < NUM_PORTS; p++) vif.tap_tvalid[p] = 1'b0;
  endfunction

  function observation_t observe();
    observation_t obs;
    obs.rst_n = vif.rst_n;
    obs.ready = vif.ready;
    obs.tod_ns = vif.tod_ns;
    obs.tap_tvalid = vif.tap_tvalid;
    obs.tap_tdata = vif.tap_tdata;
    obs.tap_tkeep = vif.tap_tkeep;
    obs.tap_tlast = vif.tap_tlast;
    obs.tap_tuser = vif.tap_tuser;
    obs.psel = vif.psel;
    obs.penable = vif.penable;
    obs.pwrite = vif.pwrite;
    obs.paddr = vif.paddr;
    obs.pwdata = vif.pwdata;
    obs.pstrb = vif.pstrb;
    obs.prdata = vif.prdata;
    obs.pready = vif.pready;
    obs.pslverr = vif.pslverr;
    obs.irq = vif.irq;
    obs.verdict_valid = vif.verdict_valid;
    obs.verdict_action = vif.verdict_action;
    obs.verdict_reason = vif.verdict_reason;
    obs.verdict_hit = vif.verdict_hit;
    obs.verdict_sub_id = vif.verdict_sub_id;
    obs.verdict_timestamp = vif.verdict_timestamp;
    return obs;
  endfunction

  // Inputs change at the falling edge
  task drive_loop();
    forever begin
      @(negedge vif.clk);
      vif.tod_ns = ptp.tick(vif.cycle);
      for (int p = 0; p < NUM_PORTS; p++) taps[p].drive();
    end
  endtask

  // Sample everything just after the falling edge, and watch for a hang
  task monitor_loop();
    forever begin
      @(negedge vif.clk);
      #1;
      scoreboard.sample(vif.cycle, observe());
      if (vif.cycle > max_cycles && !finished) begin
        $display("ERROR cycle %0d: watchdog, the test did not finish", vif.cycle);
        $display("TEST FAILED %s", test_name);
        $finish;
      end
    end
  endtask

  task start();
    if (model.self_test() != 0) dmp_report::error(0, "model self-test failed");
    idle_inputs();

    // Drop rst_n 1 ps after time 0 so the asynchronous reset sees a real falling edge
    // before the first clock edge, whatever the random power-up values
    vif.rst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    fork
      drive_loop();
      monitor_loop();
      reader.run();
    join_none
  endtask

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  task wait_until(longint cycle);
    while (vif.cycle < cycle) @(negedge vif.clk);
  endtask

  // Hold rst_n low, then release it
  task reset(int cycles = 8);
    host.sync();
    vif.rst_n = 1'b0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    host.bus_locked = 1'b0;
    host.command_claimed = 1'b0;
    host.clear_shadow();
    wait_cycles(cycles);
    vif.rst_n = 1'b1;
  endtask

  task wait_ready();
    int waited = 0;
    host.sync();
    while (vif.ready !== 1'b1 && waited < 5000) begin
      @(negedge vif.clk);
      waited++;
    end
    if (vif.ready !== 1'b1) dmp_report::error(vif.cycle, "ready did not rise");
    else $display("[%0d] ready after reset", vif.cycle);
  endtask

  // Frame on a port; start is the earliest cycle of the first beat
  function dmp_tap_job send(int port, octets_t octets, longint start = 0);
    dmp_tap_job job = new(octets);
    job.start_cycle = start;
    taps[port].queue_job(job);
    return job;
  endfunction

  // Frame whose tlast lands exactly in the given cycle, with no gaps
  function dmp_tap_job send_tlast_at(int port, octets_t octets, longint tlast);
    dmp_tap_job job = new(octets);
    job.start_cycle = tlast - job.beats() + 1;
    taps[port].queue_job(job);
    return job;
  endfunction

  task wait_taps_idle();
    bit busy;
    do begin
      busy = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) busy |= taps[p].busy();
      if (busy) @(negedge vif.clk);
    end while (busy);
  endtask

  // Let every accepted frame reach its verdict
  task wait_verdicts();
    bit pending;
    wait_taps_idle();

    // The monitor sees the last tlast after the drivers, so let it catch up first
    wait_cycles(2);
    do begin
      pending = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) pending |= model.port_pending[p].size() != 0;
      if (pending) @(negedge vif.clk);
    end while (pending);
    wait_cycles(2);
  endtask

  // Program a subscription and remember it for the final state check
  task add_subscription(key_t key, int sub, bit [31:0] conf_rev, bit sim_mode = 1'b0,
                        bit sup_enable = 1'b1);
    host.add_subscription(key, sub, conf_rev, sim_mode, sup_enable);
    used_subs[sub] = 1'b1;
  endtask

  task check_state(int sub);
    host.state_read(sub);
  endtask

  // Final checks and the verdict line
  task finish();
    bit [31:0] data;
    int errors;
    int state_before;
    wait_verdicts();
    if (vif.rst_n && vif.ready) begin
      state_before = scoreboard.state_checks;
      foreach (used_subs[sub]) check_state(sub);
      if (used_subs.size() != 0 && scoreboard.state_checks == state_before)
        dmp_report::error(vif.cycle, "final state reads could not be checked");
      reader.enabled = 1'b0;
      reader.stalled = 1'b0;
      reader.drain(model);

      if (model.records_unread() != 0)
        dmp_report::error(vif.cycle, $sformatf(
                          "%0d records never appeared at the queue head", model.records_unread()));
      host.read(REG_QUEUE_DROP_COUNT, data);
    end
    finished = 1'b1;
    wait_cycles(4);
    report();
    errors = dmp_report::errors + model.errors;
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
  endtask

  function void report();
    string reasons = "";
    for (int r = 0; r < NUM_REASONS; r++) begin
      if (model.reason_seen[r] != 0)
        reasons = {
          reasons,
          $sformatf(
              " %s=%0d/%0d", reason_name(r), scoreboard.reason_checked[r], model.reason_seen[r]
          )
        };
    end
    $display("[%0d] summary: %0d frames accepted, %0d ignored, %0d overrun, %0d verdicts checked",
             vif.cycle, model.frames_accepted, model.frames_ignored, model.frames_overrun,
             scoreboard.verdicts_checked);
    $display("[%0d] reasons (checked/predicted):%s", vif.cycle, reasons);
    $display(
        "[%0d] %0d reads checked (%0d not predictable), %0d state reads, %0d records (%0d ALARM, %0d CLEAR), %0d irq samples, %0d commands",
        vif.cycle, scoreboard.reads_checked, scoreboard.reads_unknown, scoreboard.state_checks,
        scoreboard.records_checked, scoreboard.alarms_checked, scoreboard.clears_checked,
        scoreboard.irq_checked, host.commands);
    // Lateness is comparable with its target only at the nominal time-of-day rate
    if (scoreboard.lateness_max_ns != 0 && ptp.ps_per_cycle == 12500)
      $display(
          "MEASURE alarm_lateness_max_ns=%0d alarms=%0d",
          scoreboard.lateness_max_ns,
          scoreboard.alarms_checked
      );
    if (scoreboard.verdicts_checked != 0)
      $display(
          "MEASURE latency_min=%0d latency_max=%0d variation=%0d frames=%0d",
          scoreboard.latency_min,
          scoreboard.latency_max,
          scoreboard.latency_max - scoreboard.latency_min,
          scoreboard.verdicts_checked
      );
  endfunction
endclass
