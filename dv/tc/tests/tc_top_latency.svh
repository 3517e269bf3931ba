// Corrector latency D on streams that the switch and the MACs keep busy

class tc_top_latency extends dmp_tc_top_test;
  localparam int FRAMES = 300;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    bit [1:0] epoch;
    setup();
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b1;
    env.switcher.gap_percent = 0;
    env.read_epoch(epoch);
    env.model.clear_latency();

    // Host frames back to back, one-step event messages among them
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint release_cycle = env.cycle() + 50;
      for (int i = 0; i < FRAMES; i++) begin
        int kind = $urandom_range(0, 5);
        dmp_tc_frame frame;
        if (kind < 4)
          frame = message(
              4'(kind), sequence_of(300 + p, 4'(kind)), 8'd0, i % 4, $urandom_range(64, 90)
          );
        else if (kind == 4) frame = message(MSG_FOLLOW_UP, 16'(i), 8'd0, i % 4);
        else frame = plain($urandom_range(60, 128));
        void'(env.send_host(
            p,
            frame.octets(),
            1'b1,
            1'b0,
            env.host_time(),
            epoch,
            1'b1,
            -1.0,
            release_cycle,
            "busy stream"
        ));
      end
    end
    env.drain();
    measure($sformatf(
            "tc_latency_min=%0d latency_max=%0d beats=%0d target=%0d",
            env.model.latency_min,
            env.model.latency_max,
            env.model.latency_beats,
            DELAY_CYCLES
            ));
    if (env.model.latency_min != DELAY_CYCLES || env.model.latency_max != DELAY_CYCLES)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "beat latency %0d to %0d on a busy stream, not %0d",
                           env.model.latency_min,
                           env.model.latency_max,
                           DELAY_CYCLES
                           ));
    env.read_counters();
  endtask
endclass
