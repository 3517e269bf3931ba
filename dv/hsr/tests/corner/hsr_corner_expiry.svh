// Entries expiring between the two copies

class hsr_corner_expiry extends dmp_hsr_corner_test;
  localparam int UNIT = STAMP_UNIT_CYCLES;
  localparam int SWEEP = NUM_BUCKETS * SLOT_PERIOD;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  task set_forget_time(bit prp, int forget_units);
    env.write_ctrl(1'b0, prp);
    env.host.write(REG_FORGET_TIME, 32'(forget_units));
    env.write_ctrl(1'b1, prp);
  endtask

  function dmp_hsr_model_octets_t copy_of(bit prp, int port, bit [47:0] source, bit [15:0] seq);
    if (prp) return this.prp(source, seq, port == PORT_A ? LAN_ID_A : LAN_ID_B);
    return hsr(source, seq, 64, {3'd0, port == PORT_A});
  endfunction

  // Bucket that the sweeper reaches a given number of cycles after a target cycle
  function int bucket_swept_after(longint target, int lead);
    longint next_maint = env.slot_of(KIND_MAINT, env.cycle() + 1);
    longint periods = (target + lead - next_maint) / SLOT_PERIOD;
    return int'((longint'(env.model.sweep_bucket) + periods) % NUM_BUCKETS);
  endfunction

  task body();
    dmp_hsr_tap_job first;
    dmp_hsr_tap_job second;
    bit [31:0] uniques;
    bit [15:0] seq;
    longint boundary;
    int bucket;

    for (int mode = 0; mode < 2; mode++) begin
      bit prp = mode == 1;
      string mode_name = prp ? "PRP" : "HSR";
      env.write_ctrl(1'b0);
      env.host.flush_table();
      env.configure(prp, 1'b1);
      set_forget_time(prp, 2);

      // Second copy within the forget time is a duplicate
      first  = env.send(PORT_A, copy_of(prp, PORT_A, node(50), 16'h0100), env.cycle() + 2);
      second = env.send(PORT_B, copy_of(prp, PORT_B, node(50), 16'h0100), env.cycle() + UNIT);
      env.wait_verdicts();
      expect_end({mode_name, " copy within the forget time"}, PORT_B, second, 3'b000,
                 REASON_DUPLICATE);

      // Second copy long after expiry and sweep is taken as new
      read_counter(CNT_UNIQUE_A, uniques);
      first = env.send(PORT_A, copy_of(prp, PORT_A, node(50), 16'h0101), env.cycle() + 2);
      env.wait_verdicts();
      env.wait_cycles(3 * UNIT + SWEEP);
      second = env.send(PORT_B, copy_of(prp, PORT_B, node(50), 16'h0101), env.cycle() + 2);
      env.wait_verdicts();
      expect_end({mode_name, " copy after expiry"}, PORT_B, second, 3'b100, REASON_ACCEPT);
      if (!prp) expect_head({mode_name, " copy after expiry"}, PORT_B, second, 1'b1, REASON_ACCEPT);
      expect_counter(CNT_UNIQUE_A, uniques + 1);
      progress($sformatf("%s: copies within and after a forget time of 2 units", mode_name));

      // Second copy after the entry expired but before the sweeper reached its bucket
      boundary = env.model.ready_cycle
          + ((env.cycle() + 200 - env.model.ready_cycle) / UNIT + 2) * UNIT;
      bucket = bucket_swept_after(boundary, 3000);
      seq = dmp_hsr_seq_in_bucket(node(51), 6'h11, BUCKET_W'(bucket));
      first = env.send_at(PORT_A, copy_of(prp, PORT_A, node(51), seq), env.cycle() + 150);
      second = env.send_at(PORT_B, copy_of(prp, PORT_B, node(51), seq), boundary + 600);
      env.wait_verdicts();
      env.read_bucket(bucket);
      env.wait_cycles(SWEEP);
      env.read_bucket(bucket);
      progress($sformatf(
               "%s: copy of an expired entry that was not swept yet, bucket %0d", mode_name, bucket
               ));

      // Each copy one unit later than the last, across the boundary
      for (int gap = 0; gap < 4; gap++) begin
        first = env.send(PORT_A, copy_of(prp, PORT_A, node(52), 16'(gap)), env.cycle() + 2);
        second = env.send(PORT_B, copy_of(prp, PORT_B, node(52), 16'(gap)),
                          env.cycle() + 2 + gap * UNIT);
        env.wait_verdicts();
      end
      progress($sformatf("%s: copies 0 to 3 units apart", mode_name));

      // A forget time of 0 expires every entry at once
      set_forget_time(prp, 0);
      first  = env.send(PORT_A, copy_of(prp, PORT_A, node(53), 16'h0200), env.cycle() + 2);
      second = env.send(PORT_B, copy_of(prp, PORT_B, node(53), 16'h0200), env.cycle() + 100);
      env.wait_verdicts();
      expect_end({mode_name, " copy with a forget time of 0"}, PORT_B, second, 3'b100,
                 REASON_ACCEPT);
      env.read_counters();
      env.check_table(16);
    end
  endtask
endclass
