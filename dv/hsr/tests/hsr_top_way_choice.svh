// Way choice of an insert: own entries evicted, free ways before expired ones

class hsr_top_way_choice extends dmp_hsr_top_test;
  localparam int FORGET_UNITS = 100;

  int errors_seen;

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  function void check(bit condition, string text);
    if (!condition) begin
      dmp_hsr_report::error(env.cycle(), text);
      errors_seen++;
    end
  endfunction

  // A source whose key with this SeqNr falls in the bucket
  function bit [47:0] source_for(bit [15:0] seq, int bucket, int first);
    for (int i = first; i < first + 200000; i++)
    if (dmp_hsr_bucket(node(i), seq) == 10'(bucket)) return node(i);
    dmp_hsr_report::error(env.cycle(), $sformatf("no source found for bucket %0d", bucket));
    return '0;
  endfunction

  task counter(dmp_hsr_counter_e name, output bit [31:0] value);
    env.wait_cycles(EVENT_MARGIN + 4);
    env.host.read(REG_COUNTERS + 12'(4 * int'(name)), value);
  endtask

  // Compare every way of a bucket with the keys and flags expected there
  task expect_bucket(int bucket, bit [47:0] sources[NUM_WAYS], bit [15:0] seqs[NUM_WAYS],
                     bit [5:0] flags[NUM_WAYS], string what);
    bit [31:0] words[4*NUM_WAYS];
    env.host.read_bucket(bucket, words);
    for (int w = 0; w < NUM_WAYS; w++) begin
      bit [TAG_W-1:0] tag = {words[4*w+1][TAG_W-33:0], words[4*w]};
      check(words[4*w+2][5:0] == flags[w] && (flags[w] == 0 || tag == {sources[w], seqs[w][15:10]}),
            $sformatf(
            "%s: way %0d holds tag %014h flags %06b, expected %014h %06b",
            what,
            w,
            tag,
            words[4*w+2][5:0],
            {
              sources[w], seqs[w][15:10]
            },
            flags[w]
            ));
    end
  endtask

  task send_and_wait(int port, dmp_hsr_model_octets_t octets, bit mac_error = 1'b0);
    void'(env.send(port, octets, env.cycle() + 2, mac_error));
    env.wait_verdicts();
  endtask

  // Own entries of I fill a bucket and are evicted oldest first
  task own_entries();
    int bucket = 555;
    bit [15:0] first_seq = 16'h0500;
    bit [47:0] sources[NUM_WAYS];
    bit [15:0] seqs[NUM_WAYS];
    bit [5:0] flags[NUM_WAYS];
    bit [47:0] newcomer[3];
    bit [15:0] newcomer_seq[3];
    bit [31:0] live[2];
    bit [31:0] unique_a[2];
    bit [31:0] unique_b[2];

    env.disable_engine();
    env.wait_cycles(30);
    env.host.write(REG_SEQ_COUNTER, 32'(first_seq));
    env.wait_cycles(30);
    env.enable_engine();
    for (int w = 0; w < NUM_WAYS; w++) begin
      seqs[w] = first_seq + 16'(w);
      sources[w] = source_for(seqs[w], bucket, 1000 + 4000 * w);
      flags[w] = 6'b001111;
      send_and_wait(PORT_I, interlink(sources[w]));
      env.wait_cycles(3 * int'(env.model.stamp_unit));
    end
    expect_bucket(bucket, sources, seqs, flags, "five own entries");
    counter(CNT_LIVE_EVICT, live[0]);
    counter(CNT_UNIQUE_A, unique_a[0]);
    counter(CNT_UNIQUE_B, unique_b[0]);
    foreach (newcomer[i]) begin
      newcomer[i] = node(3000 + i);
      newcomer_seq[i] = dmp_hsr_seq_in_bucket(newcomer[i], 6'(i), 10'(bucket));
    end

    // A new key evicts own entry 0, which waits for its copies
    send_and_wait(PORT_A, hsr(newcomer[0], newcomer_seq[0]));

    // Both copies of own entry 1 and the A copy of own entry 2 come back
    send_and_wait(PORT_A, hsr(sources[1], seqs[1], 70));
    send_and_wait(PORT_B, hsr(sources[1], seqs[1], 70));
    send_and_wait(PORT_A, hsr(sources[2], seqs[2], 70));

    // Own entry 1 has both copies and leaves without a count, own entry 2 counts both ways
    send_and_wait(PORT_A, hsr(newcomer[1], newcomer_seq[1]));
    send_and_wait(PORT_A, hsr(newcomer[2], newcomer_seq[2]));
    counter(CNT_LIVE_EVICT, live[1]);
    counter(CNT_UNIQUE_A, unique_a[1]);
    counter(CNT_UNIQUE_B, unique_b[1]);
    check(live[1] - live[0] == 2, $sformatf(
          "CNT_LIVE_EVICT rose by %0d, expected 2", live[1] - live[0]));
    check(unique_a[1] - unique_a[0] == 1, $sformatf(
          "CntUniqueA rose by %0d, expected 1", unique_a[1] - unique_a[0]));
    check(unique_b[1] == unique_b[0], $sformatf(
          "CntUniqueB rose by %0d, expected 0", unique_b[1] - unique_b[0]));
    for (int i = 0; i < 3; i++) begin
      sources[i] = newcomer[i];
      seqs[i] = newcomer_seq[i];
      flags[i] = 6'b100110;
    end
    expect_bucket(bucket, sources, seqs, flags, "own entries evicted");
    progress("own entries evicted oldest first, live unless both copies came back");
  endtask

  // Expired ways are reused lowest first, and a free way comes before them
  task expired_ways();
    int bucket;
    longint passed;
    bit [47:0] sources[NUM_WAYS];
    bit [15:0] seqs[NUM_WAYS];
    bit [5:0] flags[NUM_WAYS];
    bit [47:0] newcomer[3];
    bit [15:0] newcomer_seq[3];
    bit [31:0] unique_a[3];
    bit [31:0] unique_b[3];
    bit [31:0] live[2];

    // Flush first, so that no entry of the last part is swept and counted here
    env.disable_engine();
    env.wait_cycles(30);
    env.host.flush_table();
    env.host.write(REG_FORGET_TIME, 32'(FORGET_UNITS));
    env.enable_engine();

    // Five keys on A just after the sweeper passed their bucket
    bucket = (env.model.sweep_bucket + 3) % NUM_BUCKETS;
    while (env.model.sweep_bucket != (bucket + 1) % NUM_BUCKETS) env.wait_cycles(1);
    passed = env.cycle();
    for (int w = 0; w < NUM_WAYS; w++) begin
      sources[w] = node(4000 + w);
      seqs[w] = dmp_hsr_seq_in_bucket(sources[w], 6'(w + 8), 10'(bucket));
      flags[w] = 6'b100110;
      void'(env.send(PORT_A, hsr(sources[w], seqs[w]), env.cycle() + 2));
      env.wait_cycles(30);
    end
    foreach (newcomer[i]) begin
      newcomer[i] = node(4100 + i);
      newcomer_seq[i] = dmp_hsr_seq_in_bucket(newcomer[i], 6'(i + 20), 10'(bucket));
    end
    env.wait_verdicts();
    counter(CNT_UNIQUE_A, unique_a[0]);
    counter(CNT_UNIQUE_B, unique_b[0]);
    counter(CNT_LIVE_EVICT, live[0]);
    env.wait_cycles((FORGET_UNITS + 4) * int'(env.model.stamp_unit));

    // The late copy of key 0 is new and takes the lowest expired way, its own
    send_and_wait(PORT_B, hsr(sources[0], seqs[0]));
    flags[0] = 6'b011010;

    // A new key takes expired way 1
    send_and_wait(PORT_A, hsr(newcomer[0], newcomer_seq[0]));
    sources[1] = newcomer[0];
    seqs[1] = newcomer_seq[0];

    // A new key with a MAC error takes expired way 2 and leaves it free
    send_and_wait(PORT_A, hsr(newcomer[1], newcomer_seq[1], 400), 1'b1);

    // The next new key takes the free way 2, not expired way 3
    send_and_wait(PORT_A, hsr(newcomer[2], newcomer_seq[2]));
    sources[2] = newcomer[2];
    seqs[2] = newcomer_seq[2];
    expect_bucket(bucket, sources, seqs, flags, "expired and free ways");
    counter(CNT_UNIQUE_A, unique_a[1]);
    counter(CNT_LIVE_EVICT, live[1]);
    check(env.cycle() < passed + NUM_BUCKETS * SLOT_PERIOD, "the sweeper came back too early");
    check(unique_a[1] - unique_a[0] == 3, $sformatf(
          "CntUniqueA rose by %0d, expected 3", unique_a[1] - unique_a[0]));
    check(live[1] == live[0], "an insert with expired ways counted a live eviction");

    // The visit frees the two old entries and the three new ones, all expired by then
    env.wait_until(passed + NUM_BUCKETS * SLOT_PERIOD + 100);
    counter(CNT_UNIQUE_A, unique_a[2]);
    counter(CNT_UNIQUE_B, unique_b[2]);
    check(unique_a[2] - unique_a[1] == 4, $sformatf(
          "the visit counted %0d on A, expected 4", unique_a[2] - unique_a[1]));
    check(unique_b[2] - unique_b[0] == 1, $sformatf(
          "the visit counted %0d on B, expected 1", unique_b[2] - unique_b[0]));
    flags = '{default: 6'b0};
    expect_bucket(bucket, sources, seqs, flags, "after the visit");
    progress("expired ways reused lowest first, a free way before them");
  endtask

  task body();
    env.reset(8);
    env.wait_ready();
    if (env.model.stamp_unit > 64) begin
      dmp_hsr_report::error(env.cycle(), "this test needs a bench with a short stamp unit");
      return;
    end
    env.configure(1'b0);
    own_entries();
    expired_ways();
    env.read_counters();
  endtask
endclass
