// Target: capture records equal the model's in content and order, none lost

class tc_top_capture extends dmp_tc_top_test;
  localparam int ROUNDS = 120;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    int tx_records = 0;
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.host.write(REG_CAPTURE_THRESHOLD, 32'd8);
    env.host.write(REG_INT_MASK, 32'h1 << INT_CAPTURE_LEVEL);

    // Event messages of every type on every port, host frames with capture
    for (int i = 0; i < ROUNDS; i++) begin
      bit [1:0] epoch;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit [3:0] message_type = 4'($urandom_range(0, 3));
        void'(env.send(
            p,
            message(
                message_type, sequence_of(p, message_type), 8'd0, i % 4
            ).octets(),
            '0,
            "event for capture"
        ));
      end
      if (i % 4 == 0) begin
        env.read_epoch(epoch);
        void'(env.send_host(
            i % NUM_PORTS,
            message(
                4'(i % 4), 16'(i), 8'd0
            ).octets(),
            i % 8 == 0,
            1'b1,
            48'h0,
            epoch,
            1'b1,
            -1.0,
            0,
            "host capture"
        ));
        void'(env.send_host(
            (i + 3) % NUM_PORTS,
            message(
                MSG_ANNOUNCE, 16'(i)
            ).octets(),
            1'b0,
            1'b1,
            48'h0,
            epoch,
            1'b1,
            -1.0,
            0,
            "host general capture"
        ));
      end
      env.wait_cycles(120);
      if (i % 3 == 0) env.read_records(6);
    end
    env.drain();
    env.read_records();
    env.host.read(REG_CAPTURE_LEVEL, data);
    env.read_counters();
    foreach (env.records[i]) if (env.records[i].direction == DIRECTION_TX) tx_records++;
    measure($sformatf(
            "tc_capture_records=%0d read=%0d tx_records=%0d dropped=%0d record_error_max_ns=%.3f",
            env.model.records_entered,
            env.records.size(),
            tx_records,
            env.model.records_dropped,
            env.record_error_max
            ));
    if (env.model.records_dropped != 0)
      dmp_tc_report::error(env.cycle(), "records dropped without a full queue");
    if (env.records.size() != env.model.records_entered)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%0d records read, %0d entered the queue", env.records.size(), env.model.records_entered
          ));
  endtask
endclass
