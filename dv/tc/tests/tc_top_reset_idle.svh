// Reset while idle, with an access and first beats in the first cycle after reset

class tc_top_reset_idle extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    longint first_cycle;
    bit [31:0] data;
    bit error;
    dmp_tc_tx_job first_jobs[$];
    setup();
    grandmaster(0, 1'b0, others(0));
    wrap_up();

    for (int round = 0; round < 2; round++) begin
      progress($sformatf("reset while idle, round %0d", round));
      env.reset(6, first_cycle);

      // A tap beat and a transmit first beat in cycle r
      first_jobs.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        dmp_tc_packet packet = new("first cycle tap frame");
        packet.octets = message(MSG_SYNC, 16'(round * 8 + p)).octets();
        packet.destinations = only(other_port(p));
        packet.exact_cycle = first_cycle;
        env.send_packet(p, packet);
        first_jobs.push_back(env.send_host(
                             p,
                             message(
                                 MSG_DELAY_REQ, 16'(p)
                             ).octets(),
                             1'b1,
                             1'b0,
                             48'h0,
                             2'd0,
                             1'b1,
                             -1.0,
                             first_cycle,
                             "first cycle host frame"
                             ));
      end
      env.coverage.sample_event(dmp_tc_cover::EVENT_FIRST_CYCLE_TAP_BEAT, "first cycle tap beat");
      env.coverage.sample_event(dmp_tc_cover::EVENT_FIRST_CYCLE_TX_BEAT,
                                "first cycle transmit beat");

      // Access phase in cycle r
      env.host.access_at(first_cycle, round == 0 ? 1'b0 : 1'b1, round == 0 ? REG_ID : REG_CTRL,
                         32'h5, data, error);
      env.coverage.sample_event(dmp_tc_cover::EVENT_FIRST_CYCLE_ACCESS, "first cycle access");
      if (round == 0 && data != ID_VALUE)
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "ID reads 0x%08h in the first cycle after reset", data));
      env.wait_cycles(2);
      foreach (first_jobs[i])
      if (first_jobs[i].in_first_cycle != first_cycle)
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "port %0d: first beat taken in cycle %0d, not in the first cycle %0d",
                             i,
                             first_jobs[i].in_first_cycle,
                             first_cycle
                             ));
      env.program_latencies();
      env.write_ctrl(1'b1);
      env.drain();
      env.read_counters();
    end
    wrap_up();
    measure($sformatf(
            "tc_reset_idle_aborts_ignored=%0d aborts_mid_frame=%0d frames=%0d",
            total(
                1'b0
            ),
            total(
                1'b1
            ),
            env.model.frames_checked
            ));
    if (total(1'b1) != 0)
      dmp_tc_report::error(env.cycle(), "an idle MAC ended a frame on the abort beat");
  endtask

  function int total(bit mid_frame);
    int count = 0;
    foreach (env.tx[p]) count += mid_frame ? env.tx[p].aborts_mid_frame : env.tx[p].aborts_ignored;
    return count;
  endfunction
endclass
