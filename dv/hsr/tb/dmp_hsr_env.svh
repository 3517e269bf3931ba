// HSR/PRP test environment

class dmp_hsr_env;
  virtual dmp_hsr_tb_if vif;
  dmp_hsr_model model;
  dmp_hsr_monitor monitor;
  dmp_hsr_coverage coverage;
  dmp_hsr_tap_driver taps[NUM_TAPS];
  dmp_hsr_host host;
  string test_name;
  longint max_cycles;
  bit finished;
  int counter_checks;
  int bucket_checks;

  function new(virtual dmp_hsr_tb_if vif, string test_name);
    this.vif = vif;
    this.test_name = test_name;
    model = new();
    monitor = new(vif, model);
    coverage = new();
    for (int p = 0; p < NUM_TAPS; p++) taps[p] = new(vif, p);
    host = new(vif);
    max_cycles = 3_000_000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
  endfunction

  function longint cycle();
    return vif.cycle;
  endfunction

  // Inputs change at the falling edge
  task drive_loop();
    forever begin
      @(negedge vif.clk);
      for (int p = 0; p < NUM_TAPS; p++) taps[p].drive();
    end
  endtask

  task watchdog();
    forever begin
      @(negedge vif.clk);
      if (vif.cycle > max_cycles && !finished) begin
        $display("ERROR cycle %0d: watchdog, the test did not finish", vif.cycle);
        $display("TEST FAILED %s", test_name);
        $finish;
      end
    end
  endtask

  // Drop rst_n 1 ps after time 0 so that the asynchronous reset sees an edge
  task start();
    host.idle_bus();
    for (int p = 0; p < NUM_TAPS; p++) taps[p].idle();
    vif.rst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    fork
      drive_loop();
      monitor.run();
      watchdog();
    join_none
  endtask

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  task wait_until(longint target);
    while (vif.cycle < target) @(negedge vif.clk);
  endtask

  // Hold rst_n low for some cycles; the APB transfer in progress is left to finish
  task reset(int cycles = 8);
    host.sync();
    vif.rst_n = 1'b0;
    wait_cycles(cycles);
    vif.rst_n = 1'b1;
    $display("[%0d] reset released", vif.cycle);
  endtask

  task wait_ready();
    int waited = 0;
    host.sync();
    while (vif.ready !== 1'b1 && waited < 3000) begin
      @(negedge vif.clk);
      waited++;
    end
    if (vif.ready !== 1'b1) dmp_hsr_report::error(vif.cycle, "ready did not rise");
    else $display("[%0d] ready", vif.cycle);
  endtask

  // Registers
  task write_ctrl(bit enable, bit prp = 1'b0, bit cut_through = 1'b1, bit fcs = 1'b0,
                  int expect_error = 0);
    host.write(REG_CTRL, {28'h0, fcs, cut_through, prp, enable}, expect_error);
  endtask

  // Clear ENABLE and keep the other fields
  task disable_engine();
    bit [31:0] ctrl;
    host.read(REG_CTRL, ctrl);
    host.write(REG_CTRL, ctrl & ~32'h1);
  endtask

  task enable_engine();
    bit [31:0] ctrl;
    host.read(REG_CTRL, ctrl);
    host.write(REG_CTRL, ctrl | 32'h1);
  endtask

  // Disable, set the mode and options, enable
  task configure(bit prp, bit cut_through = 1'b1, bit fcs = 1'b0, bit untagged_deliver = 1'b0,
                 bit [2:0] net_id = 3'd0);
    disable_engine();
    host.write(REG_CTRL, {28'h0, fcs, cut_through, prp, 1'b0});
    host.write(REG_OPTIONS, {27'h0, untagged_deliver, 1'b0, net_id});
    host.write(REG_CTRL, {28'h0, fcs, cut_through, prp, 1'b1});
    $display("[%0d] configured %s, cut-through %0d, FCS %0d, untagged deliver %0d", vif.cycle,
             prp ? "PRP" : "HSR", cut_through, fcs, untagged_deliver);
  endtask

  // Traffic
  function dmp_hsr_tap_job send(int port, dmp_hsr_model_octets_t octets, longint start = 0,
                                bit mac_error = 1'b0);
    dmp_hsr_tap_job job = new(octets);
    job.start_cycle = start;
    job.mac_error   = mac_error;
    taps[port].queue_job(job);
    return job;
  endfunction

  // First beat in exactly this cycle, when the tap is free by then
  function dmp_hsr_tap_job send_at(int port, dmp_hsr_model_octets_t octets, longint first,
                                   bit mac_error = 1'b0);
    dmp_hsr_tap_job job = send(port, octets, first, mac_error);
    job.exact = 1'b1;
    return job;
  endfunction

  // Beat with the end of the SeqNr in exactly this cycle
  function dmp_hsr_tap_job send_seq_at(int port, dmp_hsr_model_octets_t octets, longint seq_cycle,
                                       bit mac_error = 1'b0);
    dmp_hsr_tap_job job = new(octets);
    job.start_cycle = seq_cycle - job.seq_beat();
    job.mac_error = mac_error;
    job.exact = 1'b1;
    taps[port].queue_job(job);
    return job;
  endfunction

  // tlast in exactly this cycle
  function dmp_hsr_tap_job send_tlast_at(int port, dmp_hsr_model_octets_t octets, longint tlast,
                                         bit mac_error = 1'b0);
    dmp_hsr_tap_job job = new(octets);
    job.start_cycle = tlast - job.beats() + 1;
    job.mac_error = mac_error;
    job.exact = 1'b1;
    taps[port].queue_job(job);
    return job;
  endfunction

  // Slot of a kind at or after a cycle
  function longint slot_of(dmp_hsr_kind_e kind, longint earliest);
    return model.slot_of(kind, earliest);
  endfunction

  task wait_taps_idle();
    bit busy;
    do begin
      busy = 1'b0;
      for (int p = 0; p < NUM_TAPS; p++) busy |= taps[p].busy();
      if (busy) @(negedge vif.clk);
    end while (busy);
  endtask

  // Let every frame on the taps reach its verdicts
  task wait_verdicts();
    int guard = 0;
    wait_taps_idle();
    wait_cycles(2);
    while (!model.idle() && guard < 200) begin
      @(negedge vif.clk);
      guard++;
    end
    wait_cycles(MAINT_OFFSET + EVENT_MARGIN);
  endtask

  // Read every counter; the monitor compares those that have settled. A counter that the
  // sweeper has just counted is read again a little later.
  task read_counters();
    bit [31:0] data;
    int missed = 0;
    int checked;
    int attempt;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      attempt = 0;
      do begin
        if (attempt != 0) wait_cycles(EVENT_MARGIN + 4);
        checked = monitor.counter_reads_checked;
        host.read(REG_COUNTERS + 12'(4 * c), data);
        attempt++;
      end while (monitor.counter_reads_checked == checked && attempt < 4);
      if (monitor.counter_reads_checked == checked) missed++;
    end
    if (missed != 0)
      dmp_hsr_report::error(vif.cycle, $sformatf(
                            "%0d of %0d counters could not be checked", missed, NUM_COUNTERS));
    counter_checks++;
  endtask

  function void print_counters();
    string line = "";
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      dmp_hsr_counter_e name = dmp_hsr_counter_e'(c);
      if (model.counters[c] != 0)
        line = {line, $sformatf(" %s=%0d", name.name(), model.counters[c])};
    end
    $display("[%0d] counters:%s", vif.cycle, line);
  endfunction

  task read_bucket(int bucket);
    bit [31:0] words[4*NUM_WAYS];
    int prior = monitor.table_flag_words_checked;
    host.read_bucket(bucket, words);
    if (monitor.table_flag_words_checked - prior != NUM_WAYS)
      dmp_hsr_report::error(vif.cycle, $sformatf("bucket %0d could not be checked", bucket));
    bucket_checks++;
  endtask

  // Read back the buckets that the model holds entries in, up to a limit, and a few
  // empty ones
  task check_table(int limit = 64);
    int buckets[$];
    model.used_buckets(buckets);
    if ($test$plusargs("ALL_BUCKETS")) begin
      for (int b = 0; b < NUM_BUCKETS; b++) read_bucket(b);
      return;
    end
    buckets.shuffle();
    for (int i = 0; i < buckets.size() && i < limit; i++) read_bucket(buckets[i]);
    for (int i = 0; i < 4; i++) read_bucket($urandom_range(0, NUM_BUCKETS - 1));
    $display("[%0d] %0d buckets read (%0d in use)", vif.cycle, bucket_checks, buckets.size());
  endtask

  // Latency figures of the line-rate target
  function void print_latency();
    if (monitor.heads_checked != 0)
      $display(
          "MEASURE hsr_head_latency=%0d variation=%0d",
          monitor.head_latency_max,
          monitor.head_latency_max - monitor.head_latency_min
      );
    else dmp_hsr_report::error(vif.cycle, "no head verdict measured");
    if (monitor.ends_checked != 0)
      $display(
          "MEASURE hsr_end_latency=%0d variation=%0d",
          monitor.end_latency_max,
          monitor.end_latency_max - monitor.end_latency_min
      );
    else dmp_hsr_report::error(vif.cycle, "no end verdict measured");
  endfunction

  function void report();
    string reasons = "";
    for (int r = 0; r < 16; r++) begin
      if (model.reason_count[r] != 0 || monitor.reason_checked[r] != 0)
        reasons = {reasons, $sformatf(" %s=%0d", reason_name(r), monitor.reason_checked[r])};
    end
    $display(
        "[%0d] summary: %0d frames, %0d ignored, %0d overruns, %0d head and %0d end verdicts checked, %0d missing, %0d extra",
        vif.cycle, model.frames_counted, model.frames_ignored, model.overruns,
        monitor.heads_checked, monitor.ends_checked, monitor.heads_missing + monitor.ends_missing,
        monitor.verdicts_extra);
    $display("[%0d] verdict reasons checked:%s", vif.cycle, reasons);
    $display(
        "[%0d] %0d reads checked (%0d open), %0d pslverr checked, %0d counter reads, %0d table words, %0d irq samples",
        vif.cycle, monitor.reads_checked, monitor.reads_open, monitor.errors_checked,
        monitor.counter_reads_checked, monitor.table_words_checked, monitor.irq_checked);
    $display("[%0d] table: %0d inserts, %0d evictions, %0d take-backs, %0d swept", vif.cycle,
             model.inserts, model.evictions, model.take_backs, model.sweeps_freed);
    coverage.sample_model(model, vif.cycle);
    foreach (model.cover_hits[name])
    $display("[%0d] cover %s: %0d", vif.cycle, name, model.cover_hits[name]);
    foreach (dmp_hsr_report::groups[group])
    $display("[%0d] errors in '%s': %0d", vif.cycle, group, dmp_hsr_report::groups[group]);
  endfunction

  // Fail the test when a cover point it is meant to reach was never hit
  function void require_cover(string names[]);
    foreach (names[i]) begin
      if (!model.cover_hits.exists(names[i]))
        dmp_hsr_report::error(vif.cycle, $sformatf("cover point '%s' not reached", names[i]));
    end
  endfunction

  // Final checks and the verdict line
  task finish();
    if (vif.rst_n && vif.ready) begin
      wait_verdicts();
      read_counters();
      print_counters();
    end
    finished = 1'b1;
    wait_cycles(4);
    report();
    if (monitor.verdicts_checked() == 0 && model.frames_counted != 0)
      dmp_hsr_report::error(vif.cycle, "no verdict was checked");
    if (dmp_hsr_report::errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, dmp_hsr_report::errors);
  endtask
endclass
