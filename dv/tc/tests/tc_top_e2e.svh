// End-to-end transparent clock with a grandmaster, slaves and peers

class tc_top_e2e extends dmp_tc_top_test;
  localparam int ROUNDS = 24;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // Sync and Follow_Up to every slave, Delay_Req back, peers across the switch
  task round(int index, bit [7:0] domain);
    int tags = index % 4;
    grandmaster(0, index % 2 == 1, others(0), tags, domain, index % 4 == 0);
    for (int p = 1; p < NUM_PORTS; p++) slave(p, 0, (index + p) % 4, domain);
    peer_request(5, only(6), tags, domain);
    peer_request(6, only(5), tags, domain);
    void'(env.send(3, plain($urandom_range(60, 200)).octets(), only(4), "plain"));
    void'(env.send(4, udp_event(16'(index)).octets(), only(3), "Sync over UDP"));
    env.wait_cycles($urandom_range(300, 900));
  endtask

  task body();
    bit [31:0] data;
    setup();
    env.switcher.residence_max = 4000;

    progress("E2E with the FCS on the stream");
    for (int i = 0; i < ROUNDS; i++) round(i, 8'd0);
    env.drain();

    progress("E2E without the FCS on the stream");
    env.write_ctrl(1'b1, 1'b0, 1'b0);
    for (int i = 0; i < ROUNDS / 2; i++) round(i, 8'd0);
    env.drain();

    progress("domain filter on domain 4, with traffic in domains 0 and 4");
    env.write_ctrl(1'b1, 1'b0, 1'b1);
    env.host.write(REG_DOMAIN, 32'h104);
    for (int i = 0; i < ROUNDS / 2; i++) round(i, i % 2 == 0 ? 8'd4 : 8'd0);

    // Version 1 messages pass unchanged
    begin
      dmp_tc_frame old = message(MSG_SYNC, 16'h77, 8'd4);
      old.version = 4'd1;
      void'(env.send(2, old.octets(), only(1), "PTPv1 Sync"));
    end
    wrap_up();
    measure($sformatf(
            "tc_e2e_wire_error_max_ns=%.3f messages=%0d frames=%0d corrected=%0d",
            env.wire_error_max,
            env.wire_checked,
            env.model.frames_checked,
            env.model.frames_corrected
            ));
  endtask
endclass
