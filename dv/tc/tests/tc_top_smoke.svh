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
