// A flush written next to the decision of an enabled token

class hsr_corner_flush_edge extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  task write_at(longint access_cycle, bit [11:0] addr, bit [31:0] data);
    env.wait_until(access_cycle - 1);
    env.host.write(addr, data);
    if (env.host.last_access != access_cycle)
      error($sformatf(
            "write of 0x%03h meant for cycle %0d came in cycle %0d",
            addr,
            access_cycle,
            env.host.last_access
            ));
  endtask

  // Frame on A whose end token takes slot s and that ends just before ENABLE is cleared,
  // and a flush written in cycle s + offset
  task run_offset(int bucket, int offset, bit cut_through, ref int disabled_seen);
    bit [47:0] source = node(900 + offset + 20);
    bit [15:0] seq = dmp_hsr_seq_in_bucket(source, 6'(offset + 20 + 40 * cut_through), 10'(bucket));
    bit [31:0] words[4*NUM_WAYS];
    bit [31:0] status;
    longint slot;
    longint tlast;
    dmp_hsr_tap_job job;
    corner_end_seen_t seen;
    int polls = 0;
    string what = $sformatf(
        "bucket %0d, flush %0d cycles after the end slot%s",
        bucket,
        offset,
        cut_through ? string'("") : string'(", no cut-through")
    );

    env.disable_engine();
    env.write_ctrl(1'b0, 1'b0, cut_through);
    env.write_ctrl(1'b1, 1'b0, cut_through);
    slot  = env.slot_of(KIND_A_END, env.cycle() + 80);
    tlast = slot - SLOT_LEAD - 5;
    job   = env.send_tlast_at(PORT_A, hsr(source, seq), tlast);
    write_at(tlast + 1, REG_CTRL, {29'h0, cut_through, 2'b00});
    write_at(slot + offset, REG_TABLE_CMD, 32'h0002_0000);
    do begin
      env.wait_cycles(100);
      env.host.read(REG_STATUS, status);
      polls++;
    end while (status[1] && polls < 30);
    env.wait_verdicts();

    // Decided before the flush the entry is cleared by it, decided during the flush the
    // token is disabled and writes nothing: either way the bucket is empty
    env.host.read_bucket(bucket, words);
    for (int w = 0; w < NUM_WAYS; w++) begin
      hand_checks++;
      if (words[4*w+2][5:0] != 0)
        hand_fail($sformatf("%s: way %0d has flags %06b after the flush", what, w, words[4*w+2][5:0]
                  ));
    end
    if (!end_of(PORT_A, job, seen)) error({what, ": no end verdict"});
    else if (seen.reason == REASON_DISABLED) disabled_seen++;
    progress($sformatf("%s: end verdict %s", what, seen.reason.name()));
  endtask

  task body();
    int buckets[] = '{0, 1, 2, NUM_BUCKETS - 1};
    env.configure(1'b0);
    foreach (buckets[b]) begin
      for (int ct = 0; ct < 2; ct++) begin
        int disabled_seen = 0;
        for (int offset = -6; offset <= 6; offset++)
        run_offset(buckets[b], offset, ct == 1, disabled_seen);
        hand_checks++;
        if (disabled_seen == 0 || disabled_seen == 13)
          hand_fail($sformatf(
                    "bucket %0d: %0d of 13 end tokens met the flush, expected some",
                    buckets[b],
                    disabled_seen
                    ));
        progress($sformatf(
                 "bucket %0d%s: flush against end tokens at 13 offsets, %0d disabled",
                 buckets[b],
                 ct == 1 ? string'("") : string'(" without cut-through"),
                 disabled_seen
                 ));
      end
    end
    env.read_counters();
  endtask
endclass
