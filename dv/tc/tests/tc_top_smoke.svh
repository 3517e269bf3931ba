// A few frames of every kind through the engine

class tc_top_smoke extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    setup();

    // One of each
    grandmaster(0, 1'b0, only(1));
    grandmaster(0, 1'b1, only(2), 0, 8'd0, 1'b1);
    slave(3, 0);
    peer_request(4, only(5));
    void'(env.send(6, plain(64).octets(), only(7), "plain"));
    void'(env.send(7, plain(65).octets(), only(6), "plain odd"));
    void'(env.send(1, message(MSG_SYNC, 16'h1234, 8'd0, 3).octets(), only(0), "tagged Sync"));

    // Ingress ports 9 to 15 are not used: their event messages pass unchanged
    for (int port = 9; port < 16; port++) begin
      dmp_tc_tx_job job = env.send_host(
          port % NUM_PORTS,
          message(
              MSG_SYNC, 16'(port)
          ).octets(),
          1'b1,
          1'b1,
          env.host_time(),
          2'd0,
          1'b1,
          -1.0,
          0,
          "unused ingress port"
      );
      job.sideband.ingress_port = 4'(port);
    end
    wrap_up();
    measure($sformatf(
            "tc_smoke_frames=%0d corrected=%0d records=%0d",
            env.model.frames_checked,
            env.model.frames_corrected,
            env.records.size()
            ));
    if (env.model.frames_corrected < 5)
      dmp_tc_report::error(env.cycle(), "fewer event messages corrected than sent");
  endtask
endclass
