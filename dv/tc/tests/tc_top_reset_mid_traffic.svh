// Reset with every tap, transmit stream and MAC in mid-frame

class tc_top_reset_mid_traffic extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // Long frames keep every stream inside a frame most of the time
  task traffic(int frames);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < frames; i++) begin
        dmp_tc_frame frame = i % 3 == 2 ? plain(
            400
        ) : message(
            4'(i % 4), sequence_of(p, 4'(i % 4)), 8'd0, i % 4, 400
        );
        void'(env.send(p, frame.octets(), only(other_port(p)), "long", $urandom_range(0, 300)));
      end
  endtask

  // Every stream at least two beats inside a frame and two beats short of its end
  function bit all_mid_frame();
    for (int p = 0; p < NUM_PORTS; p++) begin
      dmp_tc_packet tap = env.rx[p].current;
      dmp_tc_tx_job job = env.switcher.current[p];
      if (tap == null || env.rx[p].beat < 2 || env.rx[p].beat > tap.octets.size() / 2 - 3)
        return 1'b0;
      if (job == null || env.switcher.beat[p] < 2 || env.switcher.beat[p] > job.beats() - 3)
        return 1'b0;
      if (!env.tx[p].in_frame || env.tx[p].accepted > 150) return 1'b0;
    end
    return 1'b1;
  endfunction

  task body();
    longint first_cycle;
    int waited = 0;
    bit [31:0] data;
    setup();
    foreach (env.tx[p]) env.tx[p].stall_percent = 5;
    traffic(60);
    env.wait_cycles(3000);

    // Look after the models have acted on this edge, reset at the next one
    #1;
    while (!all_mid_frame() && waited < 40_000) begin
      env.wait_cycles(1);
      #1;
      waited++;
    end
    if (!all_mid_frame())
      dmp_tc_report::error(env.cycle(), "never found every stream in mid-frame");
    progress("reset with every stream in mid-frame");
    foreach (env.tx[p]) env.tx[p].check_underrun = 1'b0;
    env.reset(5, first_cycle);
    env.wait_ready();
    env.configure();
    env.wait_cycles(200);
    foreach (env.tx[p]) env.tx[p].check_underrun = 1'b1;
    env.drain(200_000);
    wrap_up();
    for (int p = 0; p < NUM_PORTS; p++)
      env.host.read(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_CNT_RESET_DROP, data);
    measure($sformatf(
            "tc_reset_fragments_dropped=%0d aborts_mid_frame=%0d frames=%0d",
            env.model.fragments_dropped,
            total_aborts(),
            env.model.frames_checked
            ));
    if (env.model.fragments_dropped != NUM_PORTS)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d fragments dropped, %0d streams were in mid-frame",
                           env.model.fragments_dropped,
                           NUM_PORTS
                           ));
    if (total_aborts() != NUM_PORTS)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d MACs aborted, %0d were in mid-frame", total_aborts(), NUM_PORTS));
  endtask

  function int total_aborts();
    int count = 0;
    foreach (env.tx[p]) count += env.tx[p].aborts_mid_frame;
    return count;
  endfunction
endclass
