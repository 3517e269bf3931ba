// Peer-to-peer transparent clock with link delays measured by the host

class tc_top_p2p extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    real link_error_max = 0.0;
    int measured = 0;
    dmp_tc_record_t t1[NUM_PORTS];
    dmp_tc_record_t t4[NUM_PORTS];
    bit have_t1[NUM_PORTS];
    bit have_t4[NUM_PORTS];
    bit [15:0] request_sequence[NUM_PORTS];

    setup(1'b1);
    env.switcher.residence_max = 3000;
    env.host.write(REG_RX_CAPTURE_MASK, 32'hC);

    // The host measures every link: Pdelay_Req out with capture, peer answers in one step
    progress("link delay measurement");
    foreach (env.peer_answers[p]) env.peer_answers[p] = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      dmp_tc_frame request;
      bit [1:0] epoch;
      request_sequence[p] = sequence_of(100 + p, MSG_PDELAY_REQ);
      request = message(MSG_PDELAY_REQ, request_sequence[p]);
      env.read_epoch(epoch);
      void'(env.send_host(
          p, request.octets(), 1'b0, 1'b1, '0, epoch, 1'b1, -1.0, 0, "host Pdelay_Req"
      ));
    end
    env.drain();
    env.read_records();
    foreach (env.records[i]) begin
      dmp_tc_record_t record = env.records[i];
      if (record.direction == DIRECTION_TX && record.message_type == MSG_PDELAY_REQ) begin
        t1[record.port] = record;
        have_t1[record.port] = 1'b1;
      end
      if (record.direction == DIRECTION_RX && record.message_type == MSG_PDELAY_RESP) begin
        t4[record.port] = record;
        have_t4[record.port] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      dmp_tc_packet answer = null;
      dmp_tc_walk_t walk;
      longint delay;
      real error;
      foreach (env.switcher.host_inbox[i]) begin
        walk = walk_frame(env.switcher.host_inbox[i].octets);
        if (env.switcher.host_inbox[i].ingress_port == p && walk.message_type == MSG_PDELAY_RESP)
          answer = env.switcher.host_inbox[i];
      end
      if (!have_t1[p] || !have_t4[p] || answer == null) begin
        dmp_tc_report::error(env.cycle(), $sformatf("port %0d: peer delay exchange incomplete", p));
        continue;
      end
      walk  = walk_frame(answer.octets);
      delay = (longint'(t4[p].wire_time - t1[p].wire_time) - longint'(walk.correction)) / 2;
      env.write_link_delay(p, 32'(delay));
      error = real'(delay) / 65536.0 - env.cable_ps[p] / 1000.0;
      if (error < 0.0) error = -error;
      if (error > link_error_max) link_error_max = error;
      if (error > 1.0)
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "port %0d: link delay %.3f ns, the cable has %.3f ns",
                             p,
                             real'(delay) / 65536.0,
                             env.cable_ps[p] / 1000.0
                             ));
      measured++;
    end
    env.switcher.host_inbox.delete();

    // Sync from two grandmasters gets the ingress link delay; Delay_Req passes unchanged
    progress("Sync with link delays, peer requests answered by the host");
    env.responder_on = 1'b1;
    fork
      env.responder();
    join_none
    for (int i = 0; i < 20; i++) begin
      int master = i % 3 == 2 ? 3 : 0;
      grandmaster(master, i % 2 == 1, others(master), i % 4, 8'd0, i % 5 == 0);
      slave(1 + i % 7, master);
      peer_request(i % NUM_PORTS, only(NUM_PORTS));
      env.wait_cycles($urandom_range(400, 1200));
    end
    env.drain();
    env.wait_cycles(500);
    env.responder_on = 1'b0;
    env.wait_cycles(200);
    env.drain();
    wrap_up();
    measure($sformatf(
            "tc_p2p_wire_error_max_ns=%.3f messages=%0d link_delay_error_max_ns=%.3f links=%0d answers=%0d",
            env.wire_error_max,
            env.wire_checked,
            link_error_max,
            measured,
            env.responder_answers
            ));
  endtask
endclass
