// FORGET_TIME raised and lowered around repeated inserts of one key

class hsr_corner_forget_raise extends dmp_hsr_corner_test;
  localparam bit [5:0] SEEN_A = 6'b100000;
  localparam bit [5:0] SEEN_B = 6'b010000;
  localparam bit [5:0] SENT_A = 6'b001000;
  localparam bit [5:0] SENT_B = 6'b000100;
  localparam bit [5:0] DELIVERED = 6'b000010;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  task set_forget_time(int forget_units);
    env.host.write(REG_FORGET_TIME, 32'(forget_units), 0);
    progress($sformatf("FORGET_TIME %0d", forget_units));
  endtask

  // Source whose key with this SeqNr falls well ahead of the sweeper, so that no visit
  // frees its entries while the forget time is 0
  function bit [47:0] source_ahead(int first_index, bit [15:0] seq, output int bucket);
    for (int index = first_index; index < first_index + 4096; index++) begin
      int distance;
      bucket   = int'(dmp_hsr_bucket(node(index), seq));
      distance = (bucket - env.model.sweep_bucket + NUM_BUCKETS) % NUM_BUCKETS;
      if (distance >= 300 && distance <= 900) return node(index);
    end
    error("no source ahead of the sweeper");
    return node(first_index);
  endfunction

  function int bucket_ahead();
    return (env.model.sweep_bucket + 600) % NUM_BUCKETS;
  endfunction

  // Copy of a key on a ring port, sent once the ports are quiet
  task send_copy_of(bit prp, int port, bit [47:0] source, bit [15:0] seq,
                    output dmp_hsr_tap_job job);
    dmp_hsr_model_octets_t octets;
    if (prp) octets = this.prp(source, seq, port == PORT_A ? LAN_ID_A : LAN_ID_B);
    else octets = hsr(source, seq, 64, {3'd0, port == PORT_B});
    job = env.send(port, octets, env.cycle() + 4);
    env.wait_verdicts();
  endtask

  // First copy as seen with an expired or a missing entry, and a copy after a delivery
  task expect_first(string what, bit prp, int port, dmp_hsr_tap_job job);
    if (!prp) expect_head(what, port, job, 1'b1, REASON_ACCEPT);
    expect_end_edit(what, port, job, 3'b100, EDIT_STRIP, REASON_ACCEPT);
  endtask

  task expect_duplicate(string what, int port, dmp_hsr_tap_job job);
    expect_end_edit(what, port, job, 3'b000, EDIT_NONE, REASON_DUPLICATE);
  endtask

  // Bucket as the host reads it, compared with the model by the monitor
  task read_ways(int bucket, output bit [31:0] words[4*NUM_WAYS]);
    int prior = env.monitor.table_flag_words_checked;
    env.host.read_bucket(bucket, words);
    if (env.monitor.table_flag_words_checked - prior != NUM_WAYS)
      error($sformatf("bucket %0d could not be checked", bucket));
  endtask

  // A key in one way at most, with the flags worked by hand for the ways that hold keys
  task expect_bucket(string what, int bucket, bit [47:0] sources[$], bit [15:0] seqs[$],
                     bit [5:0] flags[$]);
    bit [31:0] words[4*NUM_WAYS];
    read_ways(bucket, words);
    foreach (sources[k]) begin
      bit [TAG_W-1:0] tag = {sources[k], seqs[k][SEQ_W-1:BUCKET_W]};
      int ways = 0;
      hand_checks++;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (words[4*w+2][5:0] == '0 || {words[4*w+1][TAG_W-33:0], words[4*w]} != tag) continue;
        ways++;
        if (words[4*w+2][5:0] != flags[k])
          hand_fail($sformatf(
                    "%s: key %0d in way %0d has flags %06b, expected %06b",
                    what,
                    k,
                    w,
                    words[4*w+2][5:0],
                    flags[k]
                    ));
      end
      if (ways != 1) hand_fail($sformatf("%s: key %0d held in %0d ways", what, k, ways));
    end
  endtask

  // The reported case: one key twice on A with every entry expired, then the raise
  task reported_case();
    bit [15:0] seq = 16'h1234;
    bit [47:0] source;
    bit [31:0] uniques;
    int bucket;
    dmp_hsr_tap_job job;

    env.configure(1'b0, 1'b1);
    set_forget_time(0);
    source = source_ahead(160, seq, bucket);
    read_counter(CNT_UNIQUE_A, uniques);
    send_copy_of(1'b0, PORT_A, source, seq, job);
    expect_first("first frame on A, forget time 0", 1'b0, PORT_A, job);
    env.wait_cycles(400);
    send_copy_of(1'b0, PORT_A, source, seq, job);
    expect_first("same frame again on A, forget time 0", 1'b0, PORT_A, job);
    expect_bucket("after two frames at forget time 0", bucket, '{source}, '{seq},
                  '{SEEN_A | DELIVERED});

    set_forget_time(1000);
    expect_bucket("after the raise", bucket, '{source}, '{seq}, '{SEEN_A | DELIVERED});
    send_copy_of(1'b0, PORT_B, source, seq, job);
    expect_head("copy on B after the raise", PORT_B, job, 1'b1, REASON_ACCEPT);
    expect_duplicate("copy on B after the raise", PORT_B, job);
    expect_bucket("after the copy on B", bucket, '{source}, '{seq},
                  '{SEEN_A | SEEN_B | SENT_A | DELIVERED});

    // Three inserts replaced the entry of their own key, each seen on A only
    expect_counter(CNT_UNIQUE_A, uniques + 3);
    progress($sformatf("one key twice on A at forget time 0, then its copy on B, bucket %0d", bucket
             ));
  endtask

  // Keys of one bucket inserted while the forget time goes down and up
  task shared_bucket(bit prp);
    string mode = prp ? "PRP" : "HSR";
    int bucket = bucket_ahead();
    bit [47:0] source = node(170 + int'(prp));
    bit [15:0] keys[5];
    dmp_hsr_tap_job job;
    bit [5:0] first_a = SEEN_A | DELIVERED;
    bit [5:0] first_b = SEEN_B | DELIVERED;
    bit [5:0] dup_b;
    bit [5:0] dup_a;

    // Flags of an entry whose other copy came after the delivery
    dup_b = prp ? SEEN_A | SEEN_B | DELIVERED : SEEN_A | SEEN_B | SENT_A | DELIVERED;
    dup_a = prp ? SEEN_A | SEEN_B | DELIVERED : SEEN_A | SEEN_B | SENT_B | DELIVERED;
    for (int k = 0; k < 5; k++) keys[k] = dmp_hsr_seq_in_bucket(source, 6'(k), BUCKET_W'(bucket));

    env.configure(prp, 1'b1);

    // Keys 0 and 1 on A and B, twice each, every entry expired at once
    set_forget_time(0);
    for (int round = 0; round < 2; round++) begin
      send_copy_of(prp, PORT_A, source, keys[0], job);
      expect_first($sformatf("%s key 0 on A, round %0d", mode, round), prp, PORT_A, job);
      send_copy_of(prp, PORT_B, source, keys[1], job);
      expect_first($sformatf("%s key 1 on B, round %0d", mode, round), prp, PORT_B, job);
    end
    expect_bucket({mode, " keys 0 and 1 at forget time 0"}, bucket, '{source, source},
                  '{keys[0], keys[1]}, '{first_a, first_b});

    // Raised: each key matches in its one way, so the other copies are duplicates
    set_forget_time(1000);
    send_copy_of(prp, PORT_B, source, keys[0], job);
    expect_duplicate({mode, " key 0 on B after the raise"}, PORT_B, job);
    send_copy_of(prp, PORT_A, source, keys[1], job);
    expect_duplicate({mode, " key 1 on A after the raise"}, PORT_A, job);
    send_copy_of(prp, PORT_A, source, keys[2], job);
    expect_first({mode, " key 2 on A"}, prp, PORT_A, job);
    expect_bucket({mode, " keys 0 to 2 after the raise"}, bucket, '{source, source, source},
                  '{keys[0], keys[1], keys[2]}, '{dup_b, dup_a, first_a | (prp ? 6'b0 : SENT_B)});

    // Lowered: keys 2 and 0 come again and replace their own ways, key 3 is new
    set_forget_time(0);
    send_copy_of(prp, PORT_A, source, keys[2], job);
    expect_first({mode, " key 2 again on A, forget time 0"}, prp, PORT_A, job);
    send_copy_of(prp, PORT_A, source, keys[0], job);
    expect_first({mode, " key 0 again on A, forget time 0"}, prp, PORT_A, job);
    send_copy_of(prp, PORT_B, source, keys[3], job);
    expect_first({mode, " key 3 on B, forget time 0"}, prp, PORT_B, job);
    expect_bucket({mode, " keys 0 to 3 at forget time 0"}, bucket,
                  '{source, source, source, source}, '{keys[0], keys[1], keys[2], keys[3]},
                  '{first_a, dup_a, first_a, first_b});

    // Raised again: the copies of keys 2, 3 and 0 are duplicates, and key 4 takes the free way
    set_forget_time(1000);
    send_copy_of(prp, PORT_B, source, keys[2], job);
    expect_duplicate({mode, " key 2 on B after the second raise"}, PORT_B, job);
    send_copy_of(prp, PORT_A, source, keys[3], job);
    expect_duplicate({mode, " key 3 on A after the second raise"}, PORT_A, job);
    send_copy_of(prp, PORT_B, source, keys[0], job);
    expect_duplicate({mode, " key 0 on B after the second raise"}, PORT_B, job);
    send_copy_of(prp, PORT_B, source, keys[4], job);
    expect_first({mode, " key 4 on B"}, prp, PORT_B, job);
    expect_bucket({mode, " five keys after the second raise"}, bucket,
                  '{source, source, source, source, source},
                  '{keys[0], keys[1], keys[2], keys[3], keys[4]},
                  '{dup_b, dup_a, dup_b, dup_a, first_b | (prp ? 6'b0 : SENT_A)});

    // Full bucket, every way expired: key 3 takes its own way, not the lowest expired one
    set_forget_time(0);
    send_copy_of(prp, PORT_A, source, keys[3], job);
    expect_first({mode, " key 3 again on A in a full bucket"}, prp, PORT_A, job);
    expect_bucket({mode, " full bucket after key 3 again"}, bucket,
                  '{source, source, source, source, source},
                  '{keys[0], keys[1], keys[2], keys[3], keys[4]},
                  '{dup_b, dup_a, dup_b, first_a, first_b | (prp ? 6'b0 : SENT_A)});
    progress($sformatf(
             "%s: five keys of bucket %0d with the forget time lowered and raised", mode, bucket));

    // Leave the bucket to the sweeper
    set_forget_time(1);
    env.wait_cycles(2 * STAMP_UNIT_CYCLES + 2 * NUM_BUCKETS * SLOT_PERIOD);
    env.read_bucket(bucket);
  endtask

  task body();
    reported_case();
    env.read_counters();
    shared_bucket(1'b0);
    shared_bucket(1'b1);
    env.read_counters();
    env.check_table(16);
  endtask
endclass
