// Register writes between two frames of one port

class tc_top_config_change extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // Two host frames back to back on port p with a write whose access phase falls
  // shift cycles before the second frame's first beat
  task pair(int p, int shift, bit [11:0] address, bit [31:0] value);
    bit [1:0] epoch;
    longint release_cycle;
    bit [31:0] ignored;
    bit error;
    dmp_tc_tx_job second;
    env.read_epoch(epoch);
    release_cycle = env.cycle() + 40;
    void'(env.send_host(
        p,
        message(
            MSG_SYNC, 16'(2 * p)
        ).octets(),
        1'b1,
        1'b0,
        env.host_time(),
        epoch,
        1'b1,
        -1.0,
        release_cycle,
        "before the write"
    ));
    second = env.send_host(
        p,
        message(
            MSG_DELAY_REQ, 16'(2 * p + 1)
        ).octets(),
        1'b1,
        1'b0,
        env.host_time(),
        epoch,
        1'b1,
        -1.0,
        release_cycle + 32,
        "after the write"
    );
    env.host.access_at(release_cycle + 32 - shift, 1'b1, address, value, ignored, error);
    env.wait_cycles(60);
    if (second.in_first_cycle >= 0 && second.in_first_cycle - (release_cycle + 32 - shift) <= 1)
      env.coverage.sample_event(dmp_tc_cover::EVENT_CONFIG_BETWEEN_FRAMES,
                                "write next to a first beat");
  endtask

  task body();
    setup();
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int shift = 0; shift <= 2; shift++) begin
        pair(p, shift, REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_TX_LATENCY, $urandom_range(
             0, 1 << 26));
        pair(p, shift, REG_MAX_RESIDENCE, shift == 1 ? 32'd1 : 32'd10_000_000);
        pair(p, shift, REG_CTRL, {29'h0, 1'b1, 1'b0, shift != 1});
        pair(p, shift, REG_CTRL, 32'h5);
      end
    end
    wrap_up();
    measure($sformatf(
            "tc_config_change_frames=%0d corrected=%0d saturated=%0d",
            env.model.frames_checked,
            env.model.frames_corrected,
            env.model.frames_saturated
            ));
  endtask
endclass
