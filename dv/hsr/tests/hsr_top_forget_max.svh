// FORGET_TIME at its largest value, with ages past 0x8000 before the sweeper comes

class hsr_top_forget_max extends dmp_hsr_top_test;
  localparam int KEYS = 8;
  localparam int FORGET_MAX = (1 << FORGET_W) - 1;
  localparam int EARLY_AGE = FORGET_MAX - 4;
  localparam int LATE_AGE = FORGET_MAX + 3;

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  function void check(bit condition, string text);
    if (!condition) dmp_hsr_report::error(env.cycle(), text);
  endfunction

  task expect_counter(dmp_hsr_counter_e counter, bit [31:0] expected);
    bit [31:0] value;
    env.host.read(REG_COUNTERS + 12'(4 * int'(counter)), value);
    check(value == expected, $sformatf("%s is %0d, expected %0d", counter.name(), value, expected));
  endtask

  task body();
    longint ready;
    longint unit;
    longint last_copy = 0;
    bit [31:0] words[4*NUM_WAYS];
    bit [47:0] sources[KEYS];
    bit [15:0] seqs[KEYS];
    int buckets[KEYS];
    int stamps[KEYS];

    env.reset(8);
    env.wait_ready();
    ready = env.model.ready_cycle;
    unit  = env.model.stamp_unit;
    if (unit * LATE_AGE > 2_000_000) begin
      dmp_hsr_report::error(env.cycle(), "this test needs a bench with a short stamp unit");
      return;
    end
    env.configure(1'b0);
    env.host.write(REG_FORGET_TIME, 32'(FORGET_MAX));

    // Single copies on A, far enough apart that their copies on B do not overlap
    for (int k = 0; k < KEYS; k++) begin
      sources[k] = node(210 + k);
      buckets[k] = 100 + 120 * k;
      seqs[k] = dmp_hsr_seq_in_bucket(sources[k], 6'(k), 10'(buckets[k]));
      void'(env.send(PORT_A, hsr(sources[k], seqs[k])));
      env.wait_cycles(20 * int'(unit));
    end
    env.wait_verdicts();
    for (int k = 0; k < KEYS; k++) begin
      env.host.read_bucket(buckets[k], words);
      stamps[k] = int'(words[3][AGE_W-1:0]);
      check(words[2][5:0] == 6'b100110, $sformatf(
            "key %0d has flags %06b, expected 100110", k, words[2][5:0]));
    end
    progress($sformatf(
             "%0d keys seen on A, FORGET_TIME %0d units of %0d cycles", KEYS, FORGET_MAX, unit));

    // Copies on B of keys 0 to 2 just before expiry, of keys 3 to 5 just after it, with the
    // head token decided in the stamp unit of the age given
    for (int k = 0; k < 6; k++) begin
      int age = k < 3 ? EARLY_AGE : LATE_AGE;
      longint seq_beat = ready + longint'(stamps[k] + age) * unit - SLOT_LEAD;
      void'(env.send_seq_at(PORT_B, hsr(sources[k], seqs[k]), seq_beat));
      last_copy = seq_beat;
    end
    while (env.cycle() < last_copy + 200) begin
      env.wait_cycles(20000);
      if (env.cycle() % 100000 < 20000) progress("waiting for the copies on B");
    end
    env.wait_verdicts();
    expect_counter(CNT_RX_B, 6);
    expect_counter(CNT_DUPLICATE_B, 3);
    expect_counter(CNT_TX_C, KEYS + 3);
    progress("copies before expiry discarded, copies after it delivered");

    // Wait a whole sweep past the last expiry: every old entry is freed, the copies of keys
    // 3 to 5 stay, and the five entries seen on A only are counted
    env.wait_until(
        ready + longint'(stamps[KEYS-1] + FORGET_MAX) * unit + 2 * NUM_BUCKETS * SLOT_PERIOD + 100);
    for (int k = 0; k < KEYS; k++) begin
      int used = 0;
      int copies = 0;
      env.host.read_bucket(buckets[k], words);
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (words[4*w+2][5:0] != 0) used++;
        if (words[4*w+2][5:0] == 6'b011010) copies++;
      end
      check(used == copies && copies == (k >= 3 && k < 6 ? 1 : 0), $sformatf(
            "bucket of key %0d holds %0d entries after the sweep, %0d of them the copy on B",
            k,
            used,
            copies
            ));
    end
    expect_counter(CNT_UNIQUE_A, 5);
    expect_counter(CNT_UNIQUE_B, 0);
    env.read_counters();
  endtask
endclass
