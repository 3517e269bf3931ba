// Maintenance slots under traffic

class hsr_top_maintenance extends dmp_hsr_top_test;
  localparam int FRAMES = 48;
  localparam int SWEEP_CYCLES = NUM_BUCKETS * 12;

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Single copies on one ring port, with host reads of random buckets between them
  task single_copies(bit prp_mode, int base);
    for (int i = 0; i < FRAMES; i++) begin
      bit [47:0] source = node(base + i);
      int port = i % 2 == 0 ? PORT_A : PORT_B;
      bit [15:0] seq = 16'($urandom);
      void'(env.send(
          port, prp_mode ? prp(source, seq, port == PORT_A ? 4'hA : 4'hB) : hsr(source, seq)
      ));
      env.wait_cycles($urandom_range(20, 90));
      if (i % 8 == 7) env.read_bucket($urandom_range(0, NUM_BUCKETS - 1));
    end
    env.wait_verdicts();
    progress($sformatf("%0d single copies sent in %s", FRAMES, prp_mode ? "PRP" : "HSR"));
  endtask

  // Entries seen on A only, two and four to a bucket, which one visit frees and counts together
  task shared_buckets(int base);
    int counts[2] = '{2, 4};
    foreach (counts[k]) begin
      int bucket = $urandom_range(0, NUM_BUCKETS - 1);
      for (int j = 0; j < counts[k]; j++) begin
        bit [47:0] source = node(base + 8 * k + j);
        void'(env.send(PORT_A, hsr(source, dmp_hsr_seq_in_bucket(source, 6'(j), 10'(bucket)))));
        env.wait_cycles(40);
      end
    end
    env.wait_verdicts();
    progress("two and four entries seen on A placed in shared buckets");
  endtask

  // Let the sweeper visit every bucket twice, reading the table while it runs
  task sweep_twice();
    longint finish_cycle = env.cycle() + 2 * SWEEP_CYCLES;
    while (env.cycle() < finish_cycle) begin
      env.wait_cycles($urandom_range(600, 1500));
      env.read_bucket($urandom_range(0, NUM_BUCKETS - 1));
    end
    env.read_counters();
    env.check_table(FRAMES);
    progress($sformatf("table swept, %0d entries freed so far", env.model.sweeps_freed));
  endtask

  // Entries in the first and last buckets, a flush, then the same keys again as first copies
  task flush_edges();
    int buckets[2] = '{0, NUM_BUCKETS - 1};
    env.configure(1'b0);
    env.host.write(REG_FORGET_TIME, 32'(FORGET_TIME_RESET));
    for (int round = 0; round < 2; round++) begin
      foreach (buckets[b]) begin
        bit [47:0] source = node(400 + b);
        void'(env.send(PORT_A, hsr(source, dmp_hsr_seq_in_bucket(source, 6'(b), 10'(buckets[b])))));
        env.wait_cycles(40);
      end
      env.wait_verdicts();
      foreach (buckets[b]) env.read_bucket(buckets[b]);
      if (round == 0) begin
        env.disable_engine();
        env.wait_cycles(30);
        env.host.flush_table();
        env.enable_engine();
        foreach (buckets[b]) env.read_bucket(buckets[b]);
        progress("first and last buckets flushed");
      end
    end
    env.read_counters();
  endtask

  task body();
    int freed;

    env.reset(8);
    env.wait_ready();

    // HSR entries seen on one ring port only expire and are swept
    env.configure(1'b0);
    env.host.write(REG_FORGET_TIME, 32'd1);
    single_copies(1'b0, 100);
    shared_buckets(500);
    env.read_counters();
    sweep_twice();
    freed = env.model.sweeps_freed;

    // PRP entries seen on one LAN only count as unique when swept
    env.configure(1'b1);
    single_copies(1'b1, 200);
    sweep_twice();
    if (env.model.sweeps_freed - freed < FRAMES || freed < FRAMES)
      dmp_hsr_report::error(env.cycle(), $sformatf(
                            "the model swept %0d and %0d entries, fewer than the %0d sent",
                            freed,
                            env.model.sweeps_freed - freed,
                            FRAMES
                            ));

    // A flush clears every bucket, the first and the last included
    flush_edges();
  endtask
endclass
