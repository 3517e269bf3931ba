// Keys of one bucket that differ in a single bit of the stored tag

class hsr_corner_tag_compare extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // Key with the given tag that falls in the bucket
  function void key_of(bit [TAG_W-1:0] tag, int bucket, output bit [47:0] source,
                       output bit [15:0] seq);
    source = tag[TAG_W-1:SEQ_W-BUCKET_W];
    seq = {tag[SEQ_W-BUCKET_W-1:0], dmp_hsr_tag_hash(tag) ^ 10'(bucket)};
  endfunction

  // A copy on A of a base key, then on B a key whose tag differs in one bit, and a copy
  // on B of the base key itself
  task run_bit(int tag_bit, bit prp_mode);
    bit [TAG_W-1:0] base_tag = {node((prp_mode ? 800 : 700) + tag_bit), 6'(tag_bit)};
    bit [TAG_W-1:0] other_tag = base_tag ^ (TAG_W'(1) << tag_bit);
    int bucket = (37 * tag_bit + 11) % NUM_BUCKETS;
    bit [47:0] base_source;
    bit [15:0] base_seq;
    bit [47:0] other_source;
    bit [15:0] other_seq;
    dmp_hsr_tap_job other;
    dmp_hsr_tap_job same;
    string what = $sformatf("%s tag bit %0d", prp_mode ? "PRP" : "HSR", tag_bit);
    key_of(base_tag, bucket, base_source, base_seq);
    key_of(other_tag, bucket, other_source, other_seq);
    if (dmp_hsr_bucket(
            other_source, other_seq
        ) != 10'(bucket) || dmp_hsr_bucket(
            base_source, base_seq
        ) != 10'(bucket))
      error($sformatf("%s: keys built outside bucket %0d", what, bucket));
    if (prp_mode) begin
      void'(env.send(PORT_A, prp(base_source, base_seq, LAN_ID_A), env.cycle() + 2));
      env.wait_cycles(40);
      other = env.send(PORT_B, prp(other_source, other_seq, LAN_ID_B), env.cycle() + 2);
      env.wait_cycles(40);
      same = env.send(PORT_B, prp(base_source, base_seq, LAN_ID_B), env.cycle() + 2);
    end else begin
      void'(env.send(PORT_A, hsr(base_source, base_seq), env.cycle() + 2));
      env.wait_cycles(40);
      other = env.send(PORT_B, hsr(other_source, other_seq), env.cycle() + 2);
      env.wait_cycles(40);
      same = env.send(PORT_B, hsr(base_source, base_seq), env.cycle() + 2);
    end
    env.wait_verdicts();
    if (!prp_mode) expect_head({what, ", other key on B"}, PORT_B, other, 1'b1, REASON_ACCEPT);
    expect_end({what, ", other key on B"}, PORT_B, other, 3'b100, REASON_ACCEPT);
    expect_end({what, ", same key on B"}, PORT_B, same, 3'b000, REASON_DUPLICATE);
  endtask

  task body();
    env.configure(1'b0);
    for (int b = 0; b < TAG_W; b++) run_bit(b, 1'b0);
    progress($sformatf("HSR: keys differing in each of the %0d tag bits kept apart", TAG_W));
    env.check_table(16);
    env.configure(1'b1);
    for (int b = 0; b < TAG_W; b++) run_bit(b, 1'b1);
    progress($sformatf("PRP: keys differing in each of the %0d tag bits kept apart", TAG_W));
    env.read_counters();
    env.check_table(16);
  endtask
endclass
