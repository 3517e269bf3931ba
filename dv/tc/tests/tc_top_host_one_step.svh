// One-step Pdelay_Resp turnaround from the host and its capture records

class tc_top_host_one_step extends dmp_tc_top_test;
  localparam int REQUESTS = 6;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    int tx_records = 0;
    int rx_records = 0;
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.responder_on = 1'b1;
    fork
      env.responder();
    join_none

    // Peers ask on every port, the host answers each in one step
    for (int i = 0; i < REQUESTS; i++) begin
      for (int p = 0; p < NUM_PORTS; p++)
      if ((p + i) % 2 == 0) peer_request(p, only(NUM_PORTS), i % 4, 8'(i % 3));
      env.wait_cycles($urandom_range(500, 1500));
    end

    // Two-step answers from the host: capture only, correctionField unchanged
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [ 1:0] epoch;
      bit [15:0] sequence_id = sequence_of(200 + p, MSG_PDELAY_RESP);
      env.read_epoch(epoch);
      void'(env.send_host(
          p,
          message(
              MSG_PDELAY_RESP, sequence_id
          ).octets(),
          1'b0,
          1'b1,
          48'h0,
          epoch,
          1'b1,
          -1.0,
          0,
          "two-step Pdelay_Resp"
      ));
      void'(env.send_host(
          p,
          message(
              MSG_PDELAY_RESP_FOLLOW_UP, sequence_id
          ).octets(),
          1'b0,
          1'b1,
          48'h0,
          epoch,
          1'b1,
          -1.0,
          0,
          "Pdelay_Resp_Follow_Up"
      ));
    end
    env.drain();
    env.wait_cycles(2000);
    env.responder_on = 1'b0;
    env.wait_cycles(200);
    wrap_up();
    foreach (env.records[i])
      if (env.records[i].direction == DIRECTION_TX) tx_records++;
      else rx_records++;
    measure($sformatf(
            "tc_host_one_step_turnaround_error_max_ns=%.3f answers=%0d record_error_max_ns=%.3f records=%0d tx_records=%0d rx_records=%0d",
            env.wire_error_max,
            env.wire_checked,
            env.record_error_max,
            env.record_wire_checked,
            tx_records,
            rx_records
            ));
    if (env.responder_answers == 0 || env.wire_checked < env.responder_answers)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%0d answers sent, %0d checked against the wire", env.responder_answers, env.wire_checked
          ));
  endtask
endclass
