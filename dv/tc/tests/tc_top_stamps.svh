// Target: every stamp exactly STAMP_LATENCY after tlast, all taps at line rate

class tc_top_stamps extends dmp_tc_top_test;
  localparam int FRAMES = 2000;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'h0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < FRAMES; i++) begin
        int kind = $urandom_range(0, 7);
        dmp_tc_frame frame;
        if (kind < 4) frame = message(4'(kind), sequence_of(p, 4'(kind)), 8'd0, 0);
        else if (kind < 6) frame = message(MSG_ANNOUNCE, sequence_of(p, MSG_ANNOUNCE));
        else frame = plain(64);
        frame.min_length = 64;
        if (kind == 5) frame.truncate = 40;
        void'(env.send(p, frame.octets(), '0, "stamp only"));
      end
    end
    env.drain(FRAMES * 60);
    measure($sformatf(
            "tc_stamps=%0d valid=%0d latency_min=%0d latency_max=%0d variation=%0d target_variation=0",
            env.switcher.stamps_taken,
            env.model.stamps_valid,
            env.switcher.stamp_latency_min,
            env.switcher.stamp_latency_max,
            env.switcher.stamp_latency_max - env.switcher.stamp_latency_min
            ));
    if (env.switcher.stamp_latency_min != STAMP_LATENCY || env.switcher.stamp_latency_max != STAMP_LATENCY)
      dmp_tc_report::error(env.cycle(), "stamp latency is not STAMP_LATENCY on every frame");
    if (env.switcher.stamps_taken != NUM_PORTS * FRAMES)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%0d stamps for %0d frames", env.switcher.stamps_taken, NUM_PORTS * FRAMES));
  endtask
endclass
