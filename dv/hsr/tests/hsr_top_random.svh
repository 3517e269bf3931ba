// Long random traffic with every fault

class hsr_top_random extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Host reads of random buckets while traffic runs
  task host_reads();
    bit [31:0] words[4*NUM_WAYS];
    env.wait_cycles(20);
    while (traffic_running && !stop_traffic) begin
      env.wait_cycles($urandom_range(200, 1500));
      env.host.read_bucket($urandom_range(0, NUM_BUCKETS - 1), words);
      for (int c = CNT_UNIQUE_A; c <= CNT_LIVE_EVICT; c++)
      env.host.read(REG_COUNTERS + 12'(4 * c), words[0]);
    end
  endtask

  // Five keys of one bucket and then a sixth, which evicts a live entry
  task fill_bucket(bit [9:0] bucket);
    for (int i = 0; i < NUM_WAYS + 1; i++) begin
      bit [47:0] source = node(200 + i);
      bit [15:0] seq = dmp_hsr_seq_in_bucket(source, 6'(i), bucket);
      void'(env.send(PORT_A, prp_traffic ? prp(source, seq, LAN_ID_A) : hsr(source, seq)));
    end
  endtask

  task phase(string name, bit prp, bit cut_through, int frames);
    prp_traffic = prp;
    fcs = $urandom_range(0, 1);
    env.configure(prp, cut_through, fcs, $urandom_range(0, 1), 3'($urandom));
    read_seq_counter(interlink_seq);
    stop_traffic = 1'b0;
    fork
      traffic(frames);
      host_reads();
    join
    fill_bucket(10'($urandom));
    env.wait_verdicts();
    progress($sformatf("%s: %0d frames so far", name, frames_made));
    env.read_counters();
    env.check_table(24);
  endtask

  task body();
    env.reset(8);
    env.wait_ready();
    traffic_defaults();
    fault_percent = 35;
    overrun_percent = 2;
    runt_percent = 10;
    env.host.write(REG_IRQ_ENABLE, 32'h3);

    // Entries expire within the test, so the sweeper and reuse of expired ways count
    env.host.write(REG_FORGET_TIME, 32'd3);

    phase("HSR with cut-through", 1'b0, 1'b1, 1500);
    phase("HSR without cut-through", 1'b0, 1'b0, 800);
    phase("PRP", 1'b1, 1'b1, 1500);
    env.host.write(REG_FORGET_TIME, 32'(FORGET_TIME_RESET));
    spacing_min = 20;
    spacing_max = 60;
    phase("HSR at high load", 1'b0, 1'b1, 1500);

    // Flush, then traffic again
    env.disable_engine();
    env.wait_cycles(30);
    env.host.flush_table();
    env.enable_engine();
    phase("HSR after a flush", 1'b0, 1'b1, 400);
    env.host.write(REG_IRQ_STATUS, 32'hF);
    env.require_cover('{"KIND_A_HEAD and KIND_B_HEAD of one key in adjacent slots",
                      "KIND_A_END and KIND_B_END of one key in adjacent slots",
                      "end token before its head token", "take-back leaves the entry free",
                      "take-back clears flags", "insert by eviction", "live eviction",
                      "sweep frees an entry", "overrun head", "overrun end", "flush",
                      "end token forwards without delivery"});
  endtask
endclass
