// Random mixes of modes, traffic, faults, steps and a reset

class tc_top_random extends dmp_tc_top_test;
  localparam int PHASES = 6;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task random_frame(int p);
    int kind = $urandom_range(0, 99);
    int tags = $urandom_range(0, 3);
    bit [7:0] domain = 8'($urandom_range(0, 2));
    dmp_tc_packet packet;
    dmp_tc_frame frame;
    if (kind < 45)
      frame = message(
          4'($urandom_range(0, 3)), 16'($urandom), domain, tags, $urandom_range(60, 120)
      );
    else if (kind < 60) frame = message(4'($urandom_range(8, 12)), 16'($urandom), domain, tags);
    else if (kind < 70) frame = udp_event(16'($urandom));
    else frame = plain($urandom_range(60, 300));
    if ($urandom_range(0, 19) == 0) frame.fcs_corrupt = 1'b1;
    if ($urandom_range(0, 19) == 0) frame.truncate = $urandom_range(20, 60);
    if ($urandom_range(0, 9) == 0) frame.correction = {1'b0, 63'($urandom) << 31};
    if ($urandom_range(0, 4) == 0) begin
      bit [1:0] epoch = env.model.epoch;
      dmp_tc_tx_job job = env.send_host(
          p,
          frame.octets(),
          1'($urandom),
          1'($urandom),
          env.host_time(),
          epoch,
          $urandom_range(
              0, 9
          ) != 0,
          -1.0,
          0,
          "random host frame"
      );
      if ($urandom_range(0, 9) == 0) job.tuser_beat = $urandom_range(0, job.beats() - 1);
      return;
    end
    packet = env.send(
        p,
        frame.octets(),
        $urandom_range(
            0, 3
        ) == 0 ? others(
            p
        ) : only(
            other_port(p)
        ),
        "random",
        $urandom_range(
            0, 5000)
    );
    if ($urandom_range(0, 14) == 0) packet.error_beat = $urandom_range(0, 10);
  endtask

  task body();
    longint first_cycle;
    setup();
    env.switcher.drop_errored = 1'b0;
    foreach (env.rx[p]) env.rx[p].hold_percent = $urandom_range(0, 1) ? 20 : 0;
    foreach (env.tx[p]) env.tx[p].stall_percent = $urandom_range(0, 20);
    env.host.write(REG_RX_CAPTURE_MASK, 32'($urandom_range(0, 15)));
    for (int phase = 0; phase < PHASES; phase++) begin
      bit p2p = 1'($urandom);
      bit fcs = 1'($urandom);
      progress($sformatf("phase %0d: %s, FCS %0d", phase, p2p ? "P2P" : "E2E", fcs));
      env.drain();
      env.read_records();
      env.write_ctrl(1'b1, p2p, fcs);
      env.host.write(REG_DOMAIN, $urandom_range(0, 1) ? 32'h101 : 32'h0);
      for (int p = 0; p < NUM_PORTS; p++) env.write_link_delay(p, $urandom_range(0, 1 << 26));
      for (int i = 0; i < 150; i++) begin
        random_frame($urandom_range(0, NUM_PORTS - 1));
        if (i % 40 == 10) begin
          int q = $urandom_range(0, NUM_PORTS - 1);
          env.host.write(REG_PORT_BASE + REG_PORT_STRIDE * q + REG_PORT_TX_LATENCY,
                         env.tx[q].latency_units);
        end
        if (i == 70 && phase == 1)
          env.tod.step_at(env.cycle() + 10, $urandom_range(0, 1) ? 50_000 : -50_000);
        env.wait_cycles($urandom_range(10, 200));
      end
      if (phase == 2) begin
        progress("reset in mid-traffic");
        foreach (env.tx[p]) env.tx[p].check_underrun = 1'b0;
        env.reset(4, first_cycle);
        env.wait_ready();
        env.configure(1'b1, p2p, fcs);
        env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
        env.wait_cycles(100);
        foreach (env.tx[p]) env.tx[p].check_underrun = 1'b1;
      end
      env.read_records(8);
    end
    wrap_up();
    measure($sformatf(
            "tc_random_frames=%0d corrected=%0d saturated=%0d damaged=%0d records=%0d",
            env.model.frames_checked,
            env.model.frames_corrected,
            env.model.frames_saturated,
            env.model.frames_damaged,
            env.records.size()
            ));
  endtask
endclass
