// Bad FCS and tuser on event messages, odd lengths and frames that end early

class tc_top_damaged extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    bit [1:0] epoch;
    setup();
    env.switcher.drop_errored = 1'b0;
    env.read_epoch(epoch);
    for (int i = 0; i < 48; i++) begin
      int p = i % NUM_PORTS;
      dmp_tc_frame frame = message(4'(i % 4), 16'(i), 8'd0, i % 4, 64 + i % 5);
      dmp_tc_packet packet;
      dmp_tc_tx_job job;
      case (i % 6)
        0: frame.fcs_corrupt = 1'b1;
        1: ;
        2: frame.truncate = 14 + 4 * (i % 4) + 6 + $urandom_range(0, 20);
        3: frame.truncate = 14 + 4 * (i % 4) + 10 + 34 - 1;
        4: frame.fcs_corrupt = 1'b1;
        default: ;
      endcase
      if (frame.truncate >= 0 && frame.vlan) frame.truncate += 4;
      if (frame.truncate >= 0 && frame.hsr) frame.truncate += 6;
      job = env.send_host(p, frame.octets(), 1'b1, 1'b0, env.host_time(), epoch, 1'b1, -1.0, 0,
                          "damaged host frame");
      if (i % 6 == 1) job.tuser_beat = $urandom_range(0, job.beats() - 1);
      packet = env.send(p, frame.octets(), only(other_port(p)), "damaged port frame");
      if (i % 6 == 4) packet.error_beat = $urandom_range(0, 20);
      env.wait_cycles(100);
    end

    // Without the FCS on the stream, only tuser damages a frame
    env.drain();
    env.write_ctrl(1'b1, 1'b0, 1'b0);
    for (int i = 0; i < 16; i++) begin
      dmp_tc_frame  frame = message(4'(i % 4), 16'(100 + i), 8'd0, i % 4);
      dmp_tc_tx_job job;
      frame.fcs = 1'b0;
      job = env.send_host(
          i % NUM_PORTS,
          frame.octets(),
          1'b1,
          1'b0,
          env.host_time(),
          epoch,
          1'b1,
          -1.0,
          0,
          "host frame without FCS"
      );
      if (i % 2 == 0) job.tuser_beat = job.beats() - 1 - i % 3;
    end
    wrap_up();
    measure($sformatf(
            "tc_damaged_frames=%0d damaged=%0d corrected=%0d",
            env.model.frames_checked,
            env.model.frames_damaged,
            env.model.frames_corrected
            ));
    if (env.model.frames_damaged == 0) dmp_tc_report::error(env.cycle(), "no damaged frame");
  endtask
endclass
