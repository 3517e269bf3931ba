// Host reads without pause across a wrap of the age stamp

class hsr_top_read_wrap extends dmp_hsr_top_test;
  localparam int KEYS = 48;
  localparam int KEY_SPACING = 700;
  localparam int FILLER_SPACING = 260;
  localparam int FORGET_UNITS = 64;
  localparam int RESEND_UNITS = 8;

  longint stop_cycle;
  int last_bucket;
  int reads_done;

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Request every maintenance slot: the next read is written as soon as the last is done
  task reader();
    bit [31:0] data;
    while (env.cycle() < stop_cycle) begin
      int bucket = $urandom_range(0, 1) ? last_bucket : $urandom_range(0, NUM_BUCKETS - 1);
      env.host.write(REG_TABLE_CMD, 32'h0001_0000 | 32'(bucket));
      while (env.model.read_pending || env.cycle() < env.model.read_slot + 4) env.wait_cycles(1);
      reads_done++;

      // Read back the flags and stamps of every way now and then
      if (reads_done % 64 == 0) begin
        for (int way = 0; way < NUM_WAYS; way++) begin
          env.host.read(REG_TABLE_DATA + 12'(16 * way + 8), data);
          env.host.read(REG_TABLE_DATA + 12'(16 * way + 12), data);
        end
        env.host.read(REG_STATUS, data);
      end
    end
  endtask

  // Single copies on A that expire, and copies on B of the first keys one wrap later
  task traffic(longint start, longint wrap_cycles);
    longint next_frame = start;
    int unit = int'(env.model.stamp_unit);
    int key = 0;
    int filler = 0;
    while (next_frame < stop_cycle - 2000) begin
      bit [47:0] source;
      bit [15:0] seq;
      env.wait_until(next_frame);
      if (key < KEYS && next_frame >= start + longint'(key) * KEY_SPACING) begin
        source = node(90 + key % 6);
        seq = 16'(16'h4000 + key);
        void'(env.send(PORT_B, hsr(source, seq), env.cycle() + wrap_cycles + RESEND_UNITS * unit));
        key++;
      end else begin
        source = node(120 + filler % 16);
        seq = 16'(filler);
        filler++;
      end
      void'(env.send(PORT_A, hsr(source, seq)));
      last_bucket = int'(dmp_hsr_bucket(source, seq));
      next_frame += FILLER_SPACING;
    end
    progress($sformatf("%0d keys sent twice a wrap apart, %0d single copies", key, filler));
  endtask

  task body();
    longint start;
    longint wrap_cycles;
    longint sweeps_before;
    longint periods;
    bit [31:0] duplicates;
    bit [31:0] received;

    env.reset(8);
    env.wait_ready();
    wrap_cycles = longint'(env.model.stamp_unit) << AGE_W;
    if (env.model.stamp_unit > 64) begin
      dmp_hsr_report::error(
          env.cycle(), $sformatf(
          "stamp unit of %0d cycles, run this test on bench hsr_top_wrap", env.model.stamp_unit));
      return;
    end
    env.configure(1'b0);
    env.host.write(REG_FORGET_TIME, 32'(FORGET_UNITS));
    start = env.cycle() + 100;
    stop_cycle = start + wrap_cycles + longint'(KEYS) * KEY_SPACING + 4000;
    sweeps_before = env.model.sweep_visits;
    progress($sformatf(
             "stamp unit %0d cycles, one wrap %0d cycles, reading until cycle %0d",
             env.model.stamp_unit,
             wrap_cycles,
             stop_cycle
             ));

    fork
      reader();
      traffic(start, wrap_cycles);
    join
    env.wait_verdicts();

    // Check that the sweeper kept every second slot and that no copy a wrap later was
    // taken as a duplicate
    periods = (env.cycle() - start) / SLOT_PERIOD;
    progress($sformatf(
             "%0d host reads and %0d sweep visits in %0d periods",
             reads_done,
             env.model.sweep_visits - sweeps_before,
             periods
             ));
    if (longint'(reads_done) * 10 < (stop_cycle - start) / SLOT_PERIOD / 2 * 9)
      dmp_hsr_report::error(env.cycle(), "host reads did not request every slot");
    if (env.model.sweep_visits - sweeps_before < periods / 2 - 2)
      dmp_hsr_report::error(env.cycle(), "sweeper took fewer than every second slot");
    env.read_counters();
    env.host.read(REG_COUNTERS + 12'(4 * CNT_DUPLICATE_B), duplicates);
    env.host.read(REG_COUNTERS + 12'(4 * CNT_RX_B), received);
    if (duplicates != 0 || received != KEYS)
      dmp_hsr_report::error(
          env.cycle(), $sformatf(
          "copies on B a wrap later: %0d received, %0d duplicates", received, duplicates));
    env.check_table();
    progress("copies a wrap later taken as first copies");
  endtask
endclass
