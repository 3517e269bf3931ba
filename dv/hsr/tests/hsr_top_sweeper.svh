// Sweeper order, host reads in its slots and the expiry limit

class hsr_top_sweeper extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Single copy on A of a key in the given bucket
  task insert(int index, int bucket, longint cycle);
    bit [47:0] source = node(40 + index);
    bit [15:0] seq = dmp_hsr_seq_in_bucket(source, 6'(index), 10'(bucket));
    env.wait_until(cycle);
    void'(env.send(PORT_A, hsr(source, seq)));
  endtask

  task read_unique(longint cycle);
    bit [31:0] data;
    env.wait_until(cycle - 1);
    env.host.read(REG_COUNTERS + 12'(4 * CNT_UNIQUE_A), data);
    progress($sformatf("CntUniqueA %0d, model %0d", data, env.model.counters[CNT_UNIQUE_A]));
  endtask

  task read_unique_both(output bit [31:0] unique_a, output bit [31:0] unique_b);
    env.host.read(REG_COUNTERS + 12'(4 * CNT_UNIQUE_A), unique_a);
    env.host.read(REG_COUNTERS + 12'(4 * CNT_UNIQUE_B), unique_b);
    progress($sformatf(
             "CntUniqueA %0d, CntUniqueB %0d, model %0d and %0d",
             unique_a,
             unique_b,
             env.model.counters[CNT_UNIQUE_A],
             env.model.counters[CNT_UNIQUE_B]
             ));
  endtask

  task body();
    longint ready;
    longint maint;
    longint near;
    bit [15:0] seq;
    int bucket;
    bit [31:0] data;
    bit [31:0] before_a;
    bit [31:0] before_b;
    bit [31:0] after_a;
    bit [31:0] after_b;

    env.reset(8);
    env.wait_ready();
    ready = env.model.ready_cycle;
    maint = ready + MAINT_OFFSET;
    env.configure(1'b0);
    env.host.write(REG_FORGET_TIME, 32'd1);

    // Entries of stamp 0 in buckets 600 and 624, and of stamp 1 in bucket 800
    insert(0, 600, ready + 200);
    insert(1, 624, ready + 400);
    insert(4, 623, ready + 600);
    insert(5, 625, ready + 800);
    insert(6, 626, ready + 1000);
    insert(2, 800, ready + 5000);

    // Buckets of two entries each, swept in one visit next to tokens of other buckets
    for (int j = 0; j < 5; j++) begin
      insert(10 + 2 * j, 700 + 10 * j, ready + 1100 + 160 * j);
      insert(11 + 2 * j, 700 + 10 * j, ready + 1180 + 160 * j);
    end

    // Bucket 600 is swept in maintenance slot 600
    read_unique(maint + 12 * 600 - 60);
    read_unique(maint + 12 * 600 + 60);

    // A host read takes slot 624, so bucket 624 waits for slot 625; a head token of the
    // read bucket just after slot 624 is not in the copy
    void'(env.send_seq_at(
        PORT_A,
        hsr(
            node(47), dmp_hsr_seq_in_bucket(node(47), 6'd7, 10'd5)
        ),
        maint + 12 * 624 + 2 - 4
    ));
    env.wait_until(maint + 12 * 624 - 8);
    env.host.write(REG_TABLE_CMD, 32'h0001_0000 | 32'd5);
    read_unique(maint + 12 * 626 + 60);
    env.host.read(REG_TABLE_DATA + 12'h008, data);
    env.host.read(REG_TABLE_DATA + 12'h018, data);

    // Tokens 4 and 2 cycles before and after the sweep of a full bucket
    near = maint + 12 * 701;
    void'(env.send_tlast_at(PORT_B, hsr(node(60), 16'h0100), near - 4 - 4));
    near = maint + 12 * 711;
    void'(env.send_tlast_at(PORT_I, interlink(node(61)), near - 2 - 4));
    near = maint + 12 * 721;
    void'(env.send_seq_at(PORT_A, hsr(node(62), 16'h0100), near + 2 - 4));
    near = maint + 12 * 731;
    void'(env.send_seq_at(PORT_B, hsr(node(63), 16'h0100), near + 4 - 4));
    env.wait_until(maint + 12 * 760);
    for (int j = 0; j < 5; j++) env.read_bucket(700 + 10 * j);

    // Bucket 800 is swept in slot 801 with an age of exactly FORGET_TIME
    read_unique(maint + 12 * 801 - 60);
    read_unique(maint + 12 * 801 + 60);
    for (int b = 623; b <= 626; b++) env.read_bucket(b);
    env.read_bucket(600);
    env.read_bucket(800);

    // Fill a bucket with five entries seen on one LAN only, three on A and two on B
    bucket = (env.model.sweep_bucket + 600) % NUM_BUCKETS;
    for (int j = 0; j < NUM_WAYS; j++) begin
      bit [47:0] source = node(80 + j);
      void'(env.send(
          j < 3 ? PORT_A : PORT_B, hsr(source, dmp_hsr_seq_in_bucket(source, 6'(j), 10'(bucket)))
      ));
      env.wait_verdicts();
    end
    env.read_bucket(bucket);

    // Read the counters just before and just after the visit, and again once the
    // monitor predicts them
    while (env.model.sweep_bucket != bucket) env.wait_cycles(1);
    env.wait_cycles(5);
    read_unique_both(before_a, before_b);
    while (env.model.sweep_bucket != (bucket + 1) % NUM_BUCKETS) env.wait_cycles(1);
    env.wait_cycles(5);
    read_unique_both(after_a, after_b);
    if (after_a - before_a != 3 || after_b - before_b != 2)
      dmp_hsr_report::error(env.cycle(), $sformatf(
                            "visit of bucket %0d counted %0d on A and %0d on B, expected 3 and 2",
                            bucket,
                            after_a - before_a,
                            after_b - before_b
                            ));
    env.wait_cycles(60);
    read_unique_both(after_a, after_b);
    env.read_bucket(bucket);
    env.require_cover('{"sweep counts a full bucket of one-LAN entries"});
    progress($sformatf("bucket %0d of five one-LAN entries swept in one visit", bucket));

    // Write a read just after another read's slot, so that it waits for a sweep
    env.host.write(REG_TABLE_CMD, 32'h0001_0000 | 32'(bucket));
    while (env.model.read_pending || env.cycle() < env.model.read_slot + 4) env.wait_cycles(1);
    env.host.write(REG_TABLE_CMD, 32'h0001_0000 | 32'((bucket + 1) % NUM_BUCKETS));
    env.wait_cycles(40);
    env.host.read(REG_STATUS, data);
    env.host.read(REG_TABLE_DATA + 12'h008, data);
    env.require_cover('{"host read waits for a sweep"});
    progress("host read written after a read's slot waits two periods");

    // A host read holds the entry that an end token of I inserted in the slot just before
    env.host.write(REG_FORGET_TIME, 32'(FORGET_TIME_RESET));
    read_seq_counter(seq);
    bucket = int'(dmp_hsr_bucket(node(65), seq));
    near   = env.slot_of(KIND_MAINT, env.cycle() + 60);
    void'(env.send_tlast_at(PORT_I, interlink(node(65)), near - 2 - 4));
    env.wait_until(near - 8);
    env.host.write(REG_TABLE_CMD, 32'h0001_0000 | 32'(bucket));
    env.wait_cycles(20);
    for (int i = 0; i < 4 * NUM_WAYS; i++) env.host.read(REG_TABLE_DATA + 12'(4 * i), data);
    env.require_cover('{"host read of a bucket decided in the same period"});
    progress($sformatf("host read of bucket %0d next to an end token of I", bucket));

    // The second copy of a key comes after the entry expired and before the sweeper
    // reaches it, so it is a new frame
    env.host.write(REG_FORGET_TIME, 32'd1);
    bucket = (env.model.sweep_bucket + 520) % NUM_BUCKETS;
    seq = dmp_hsr_seq_in_bucket(node(70), 6'd9, 10'(bucket));
    void'(env.send(PORT_A, hsr(node(70), seq)));
    env.wait_verdicts();
    near = ready + 4096 * ((env.cycle() - ready) / 4096 + 1);
    void'(env.send(PORT_B, hsr(node(70), seq), near + 50));
    env.wait_verdicts();
    env.read_bucket(bucket);
    progress($sformatf("copy after expiry in bucket %0d", bucket));
  endtask
endclass
