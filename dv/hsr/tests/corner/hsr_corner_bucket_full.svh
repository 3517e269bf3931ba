// A bucket full of live entries

class hsr_corner_bucket_full extends dmp_hsr_corner_test;
  localparam int UNIT = STAMP_UNIT_CYCLES;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // Keys of one bucket, one source each
  function void keys_in(int bucket, int count, int first_node, ref bit [47:0] sources[$],
                        ref bit [15:0] seqs[$]);
    sources.delete();
    seqs.delete();
    for (int i = 0; i < count; i++) begin
      sources.push_back(node(first_node + i));
      seqs.push_back(dmp_hsr_seq_in_bucket(node(first_node + i), 6'(i + 3), BUCKET_W'(bucket)));
    end
  endfunction

  task read_irq(output bit [31:0] status);
    env.host.read(REG_IRQ_STATUS, status);
  endtask

  task body();
    bit [47:0] sources[$];
    bit [15:0] seqs[$];
    dmp_hsr_tap_job jobs[$];
    dmp_hsr_tap_job job;
    bit [31:0] evictions;
    bit [31:0] uniques;
    bit [31:0] status;
    int bucket = 613;

    // HSR: five keys seen on A only, then a sixth evicts the lowest way
    env.configure(1'b0, 1'b1);
    env.host.write(REG_IRQ_ENABLE, 32'h1);
    keys_in(bucket, 8, 40, sources, seqs);
    for (int i = 0; i < 5; i++)
      jobs.push_back(env.send(PORT_A, hsr(sources[i], seqs[i], 64, 4'h1), env.cycle() + 2));
    env.wait_verdicts();
    expect_counter(CNT_LIVE_EVICT, 0);
    job = env.send(PORT_A, hsr(sources[5], seqs[5], 64, 4'h1), env.cycle() + 2);
    env.wait_verdicts();
    expect_head("sixth key on A", PORT_A, job, 1'b1, REASON_ACCEPT);
    expect_counter(CNT_LIVE_EVICT, 1);
    read_irq(status);
    hand_checks++;
    if (!status[IRQ_LIVE_EVICT]) hand_fail("IRQ_STATUS.LIVE_EVICT not set by a live eviction");
    if (env.vif.irq !== 1'b1) hand_fail("irq low with LIVE_EVICT set and enabled");
    env.read_bucket(bucket);
    progress("bucket full in HSR, the oldest entry evicted");

    // The copy of the evicted key is taken as new and evicts again. Every stamp is the same,
    // so it takes way 0 from key 5, whose copy is then new as well.
    for (int i = 0; i < 6; i++) begin
      job = env.send(PORT_B, hsr(sources[i], seqs[i], 64, 4'h0), env.cycle() + 2);
      env.wait_verdicts();
      expect_end($sformatf("B copy of key %0d", i), PORT_B, job, i % 5 == 0 ? 3'b100 : 3'b000,
                 i % 5 == 0 ? REASON_ACCEPT : REASON_DUPLICATE);
    end
    env.read_counters();
    env.host.write(REG_IRQ_STATUS, 32'h1);
    env.read_bucket(bucket);
    progress("B copies after the eviction");

    // A long errored frame on A holds way 0 while B fills ways 1 to 4, its take-back frees
    // way 0, and a newer key there leaves way 1 the oldest
    bucket = 77;
    keys_in(bucket, 8, 60, sources, seqs);
    void'(env.send_at(PORT_A, hsr(sources[0], seqs[0], 400, 4'h1), env.cycle() + 4, 1'b1));
    for (int i = 1; i < 5; i++)
      void'(env.send(PORT_B, hsr(sources[i], seqs[i], 64, 4'h0), env.cycle() + 30));
    env.wait_verdicts();
    env.read_bucket(bucket);
    env.wait_cycles(UNIT);
    void'(env.send(PORT_A, hsr(sources[5], seqs[5], 64, 4'h1), env.cycle() + 2));
    env.wait_verdicts();
    read_counter(CNT_LIVE_EVICT, evictions);
    void'(env.send(PORT_A, hsr(sources[6], seqs[6], 64, 4'h1), env.cycle() + 2));
    env.wait_verdicts();
    env.read_bucket(bucket);
    expect_counter(CNT_LIVE_EVICT, evictions + 1);
    job = env.send(PORT_A, hsr(sources[1], seqs[1], 64, 4'h1), env.cycle() + 2);
    env.wait_verdicts();
    expect_head("A copy of the evicted oldest key", PORT_A, job, 1'b1, REASON_ACCEPT);
    expect_end("A copy of the evicted oldest key", PORT_A, job, 3'b100, REASON_ACCEPT);
    job = env.send(PORT_A, hsr(sources[4], seqs[4], 64, 4'h1), env.cycle() + 2);
    env.wait_verdicts();
    expect_end("A copy of a key still held", PORT_A, job, 3'b000, REASON_DUPLICATE);
    env.read_counters();
    progress("the oldest stamp is evicted, not the lowest way");

    // Complete entries leave without a count
    bucket = 301;
    keys_in(bucket, 7, 80, sources, seqs);
    read_counter(CNT_LIVE_EVICT, evictions);
    for (int i = 0; i < 7; i++) begin
      void'(env.send(PORT_A, hsr(sources[i], seqs[i], 64, 4'h1), env.cycle() + 2));
      void'(env.send(PORT_B, hsr(sources[i], seqs[i], 64, 4'h0), env.cycle() + 2));
      env.wait_verdicts();
    end
    env.read_bucket(bucket);
    expect_counter(CNT_LIVE_EVICT, evictions);
    env.read_counters();
    progress("complete entries evicted without a count");

    // PRP: LAN A only entries count CntUniqueA and a live eviction when pushed out
    env.configure(1'b1, 1'b1);
    bucket = 900;
    keys_in(bucket, 7, 100, sources, seqs);
    read_counter(CNT_LIVE_EVICT, evictions);
    read_counter(CNT_UNIQUE_A, uniques);
    for (int i = 0; i < 7; i++) begin
      void'(env.send(PORT_A, prp(sources[i], seqs[i], LAN_ID_A), env.cycle() + 2));
      env.wait_verdicts();
    end
    env.read_bucket(bucket);
    expect_counter(CNT_LIVE_EVICT, evictions + 2);
    expect_counter(CNT_UNIQUE_A, uniques + 2);
    // Equal stamps: key 5 took way 0 from key 0 and key 6 took it from key 5
    job = env.send(PORT_B, prp(sources[5], seqs[5], LAN_ID_B), env.cycle() + 2);
    env.wait_verdicts();
    expect_end("LAN B copy of an evicted key", PORT_B, job, 3'b100, REASON_ACCEPT);
    job = env.send(PORT_B, prp(sources[4], seqs[4], LAN_ID_B), env.cycle() + 2);
    env.wait_verdicts();
    expect_end("LAN B copy of a live key", PORT_B, job, 3'b000, REASON_DUPLICATE);
    env.read_counters();
    progress("PRP bucket full");

    // Expired ways are reused before any live way
    env.write_ctrl(1'b0, 1'b1);
    env.host.write(REG_FORGET_TIME, 32'd1);
    env.write_ctrl(1'b1, 1'b1);
    bucket = 450;
    keys_in(bucket, 7, 120, sources, seqs);
    for (int i = 0; i < 5; i++) void'(env.send(PORT_A, prp(sources[i], seqs[i], LAN_ID_A)));
    env.wait_verdicts();
    env.read_counters();
    env.wait_cycles(2 * UNIT);
    read_counter(CNT_LIVE_EVICT, evictions);
    void'(env.send(PORT_B, prp(sources[5], seqs[5], LAN_ID_B)));
    env.wait_verdicts();
    expect_counter(CNT_LIVE_EVICT, evictions);
    env.read_bucket(bucket);
    progress("expired ways reused without a live eviction");

    // Let the sweeper pass every bucket once, so every expired entry has left and counted
    env.wait_cycles(NUM_BUCKETS * SLOT_PERIOD + 200);
    env.read_counters();
    env.print_counters();
    env.read_bucket(77);
    env.read_bucket(900);
    env.read_bucket(450);
    progress("every expired entry swept");
    env.check_table(16);
  endtask
endclass
