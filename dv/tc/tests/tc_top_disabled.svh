// Engine disabled: every frame unchanged, stamps still issued, no records

class tc_top_disabled extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    env.write_ctrl(1'b0);
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);

    for (int i = 0; i < 16; i++) begin
      dmp_tc_frame bad;
      dmp_tc_packet packet;
      bit [1:0] epoch;
      grandmaster(i % NUM_PORTS, i % 2 == 1, others(i % NUM_PORTS), i % 4);
      slave(1 + i % 7, 0);
      peer_request(i % NUM_PORTS, only((i + 3) % NUM_PORTS));

      // A bad FCS and a MAC error pass as they came
      bad = message(MSG_SYNC, 16'(i), 8'd0, i % 4);
      bad.fcs_corrupt = 1'b1;
      void'(env.send(2, bad.octets(), only(3), "Sync with a bad FCS"));
      packet =
          env.send(4, message(MSG_DELAY_REQ, 16'(i)).octets(), only(5), "Delay_Req with tuser");
      packet.error_beat = 20;
      env.read_epoch(epoch);
      void'(env.send_host(
          i % NUM_PORTS,
          message(
              MSG_PDELAY_RESP, 16'(i)
          ).octets(),
          1'b1,
          1'b1,
          48'h0,
          epoch,
          1'b1,
          -1.0,
          0,
          "one-step host frame"
      ));
      env.wait_cycles(600);
    end
    env.switcher.drop_errored = 1'b0;
    for (int i = 0; i < 8; i++) begin
      dmp_tc_packet packet = env.send(
          i,
          message(
              MSG_SYNC, 16'(100 + i)
          ).octets(),
          only(
              other_port(i)
          ),
          "forwarded Sync with tuser"
      );
      packet.error_beat = i;
    end
    wrap_up();
    if (env.model.frames_corrected != 0 || env.model.frames_saturated != 0)
      dmp_tc_report::error(env.cycle(), "frames corrected while disabled");
    if (env.records.size() != 0)
      dmp_tc_report::error(env.cycle(), "capture records while disabled");
    measure($sformatf(
            "tc_disabled_frames=%0d damaged=%0d stamps=%0d records=%0d",
            env.model.frames_checked,
            env.model.frames_damaged,
            env.model.stamps_checked,
            env.records.size()
            ));
  endtask
endclass
