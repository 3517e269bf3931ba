// Transmit records: the cycle they become readable, and ENABLE written next to the first beat

class tc_top_tx_record_timing extends dmp_tc_top_test;
  localparam int READABLE_AFTER = 4;
  localparam int BEATS = 32;
  int trials;
  int records_expected;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // First cycle at or after the offer in which the drain visits the source
  function longint entry_cycle(int source, longint offer_cycle);
    longint k = offer_cycle;
    while ((k - env.model.ready_cycle) % NUM_SOURCES != source) k++;
    return k;
  endfunction

  // A host Delay_Req with capture on port p, released in a known cycle; WORD3 is read in
  // t' + shift, where t' is the cycle its record enters the queue
  task readable_trial(int p, int shift);
    bit [31:0] data;
    bit error;
    longint release_cycle = env.cycle() + 10;
    longint last = release_cycle + DELAY_CYCLES + BEATS - 1;
    longint entered = entry_cycle(NUM_PORTS + p, last + 1);
    bit readable = shift >= READABLE_AFTER;
    void'(env.send_host(
        p,
        message(
            MSG_DELAY_REQ, 16'(trials)
        ).octets(),
        1'b1,
        1'b1,
        env.host_time(),
        env.model.epoch,
        1'b1,
        -1.0,
        release_cycle,
        "Delay_Req with capture"
    ));
    trials++;
    records_expected++;
    env.host.access_at(entered + shift, 1'b0, REG_CAPTURE_WORD3, 32'h0, data, error);
    if (env.tx[p].frame.accept_cycle + BEATS - 1 != last)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d: the tlast left in cycle %0d, not %0d",
                           p,
                           env.tx[p].frame.accept_cycle + BEATS - 1,
                           last
                           ));
    if (data[31] != readable)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "port %0d: CAPTURE_WORD3 0x%08h in t' + %0d, VALID %0d expected", p, data, shift, readable
          ));
    env.wait_until(entered + READABLE_AFTER + 2);
    env.read_records();
  endtask

  // ENABLE written with its access phase shift cycles after the first beat's cycle c
  task enable_trial(int p, int shift, bit enable_before);
    bit [31:0] ignored;
    bit error;
    longint release_cycle;
    env.host.write(REG_CTRL, {29'h0, 1'b1, 1'b0, enable_before});
    release_cycle = env.cycle() + 10;
    void'(env.send_host(
        p,
        message(
            MSG_SYNC, 16'(trials)
        ).octets(),
        1'b0,
        1'b1,
        env.host_time(),
        env.model.epoch,
        1'b1,
        -1.0,
        release_cycle,
        "Sync with capture next to an ENABLE write"
    ));
    trials++;
    if (shift < 0 ? !enable_before : enable_before) records_expected++;
    env.host.access_at(release_cycle + shift, 1'b1, REG_CTRL, {29'h0, 1'b1, 1'b0, !enable_before},
                       ignored, error);
    env.wait_cycles(70);
    env.read_records();
  endtask

  task body();
    setup();
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b1;

    progress("transmit records read 2 to 5 cycles after they enter");
    for (int shift = 2; shift <= 5; shift++)
      for (int p = 0; p < NUM_PORTS; p += 3) readable_trial(p, shift);

    progress("ENABLE written the cycle before, in and after the first beat's cycle");
    for (int shift = -1; shift <= 1; shift++) begin
      enable_trial(shift + 1, shift, 1'b1);
      enable_trial(shift + 4, shift, 1'b0);
    end
    env.host.write(REG_CTRL, 32'h5);

    wrap_up();
    measure($sformatf("tc_tx_record_timing_trials=%0d records=%0d", trials, env.records.size()));
    if (env.records.size() != records_expected)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d records read, %0d expected", env.records.size(), records_expected));
  endtask
endclass
