// Counters, status bits and the capture queue read while traffic flows

class tc_top_counters_traffic extends dmp_tc_top_test;
  bit reading;
  bit popping;
  bit clearing;
  int reads;
  int clears;
  int status_clears;
  int pops;
  bit [31:0] last_value[bit [11:0]];
  bit [11:0] counters[$];

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  function bit [11:0] port_register(int p, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset);
  endfunction

  // Event messages that are corrected or saturated, general and other frames, errors
  task random_frame(int p);
    int kind = $urandom_range(0, 99);
    dmp_tc_frame frame;
    dmp_tc_packet packet;
    if (kind < 50)
      frame = message(
          4'($urandom_range(
              0, 3
          )),
          16'($urandom),
          8'd0,
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              60, 100)
      );
    else if (kind < 65) frame = message(4'($urandom_range(8, 13)), 16'($urandom));
    else frame = plain($urandom_range(60, 160));
    if ($urandom_range(0, 9) == 0) frame.fcs_corrupt = 1'b1;
    if ($urandom_range(0, 5) == 0) begin
      dmp_tc_tx_job job = env.send_host(
          p,
          frame.octets(),
          1'($urandom),
          1'($urandom),
          env.host_time(),
          env.model.epoch,
          $urandom_range(
              0, 3
          ) != 0,
          -1.0,
          0,
          "host frame"
      );
      if ($urandom_range(0, 7) == 0) job.tuser_beat = $urandom_range(0, job.beats() - 1);
      return;
    end
    packet = env.send(
        p,
        frame.octets(),
        $urandom_range(
            0, 3
        ) == 0 ? others(
            p
        ) : only(
            other_port(p)
        ),
        "traffic",
        $urandom_range(
            20, 700)
    );
    if ($urandom_range(0, 11) == 0) packet.error_beat = $urandom_range(0, 12);
  endtask

  task traffic(int frames, int gap_max);
    for (int i = 0; i < frames; i++) begin
      random_frame($urandom_range(0, NUM_PORTS - 1));
      env.wait_cycles($urandom_range(2, gap_max));
    end
  endtask

  // Counters never go down between two clears; the model checks every value
  task reader();
    bit [11:0] extra[] = '{
        REG_TOD_STEP_COUNT,
        REG_CAPTURE_DROP_COUNT,
        REG_INT_STATUS,
        REG_CAPTURE_LEVEL,
        REG_TOD_EPOCH
    };
    while (reading) begin
      bit [31:0] data;
      bit [11:0] address;
      int choice = $urandom_range(0, 99);
      if (choice < 70) address = counters[$urandom_range(0, counters.size()-1)];
      else address = extra[$urandom_range(0, extra.size()-1)];
      env.host.read(address, data);
      reads++;

      // Leave the bus free for a cycle so that other callers get it
      env.wait_cycles($urandom_range(1, 3));
      if (address != REG_INT_STATUS && address != REG_CAPTURE_LEVEL && address != REG_TOD_EPOCH)
      begin
        if (last_value.exists(address) && data < last_value[address])
          dmp_tc_report::error(env.cycle(), $sformatf(
                               "counter 0x%03h went down from %0d to %0d without a clear",
                               address,
                               last_value[address],
                               data
                               ));
        last_value[address] = data;
      end
      if (clearing && reads % 97 == 0) begin
        env.host.write(REG_COMMAND, 32'h1 << COMMAND_CLEAR_COUNTERS);
        last_value.delete();
        clears++;
      end
      if (reads % 61 == 0) begin
        env.host.write(REG_INT_STATUS, 32'($urandom_range(1, 63)));
        status_clears++;
      end
      if (popping && reads % 3 == 0) begin
        bit valid;
        dmp_tc_record_t record;
        env.host.pop_record(valid, record);
        if (valid) begin
          env.records.push_back(record);
          env.check_record_wire(record);
          pops++;
        end
      end
    end
  endtask

  // Every frame counts exactly one of CNT_CORRECTED, CNT_UNCHANGED and CNT_SATURATED
  task count_known_frames(int per_port);
    bit [31:0] data;
    int damaged_expected[NUM_PORTS];
    env.host.write(REG_COMMAND, 32'h1 << COMMAND_CLEAR_COUNTERS);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < per_port; i++) begin
        dmp_tc_frame frame = i % 3 == 0 ? plain(
            70
        ) : message(
            4'(i % 4), sequence_of(p, 4'(i % 4)), 8'd0, i % 4
        );
        frame.fcs_corrupt = i % 5 == 1;
        damaged_expected[p] += int'(frame.fcs_corrupt);
        void'(env.send_host(
            p,
            frame.octets(),
            i % 2 == 0,
            1'b0,
            env.host_time(),
            env.model.epoch,
            i % 7 != 3,
            -1.0,
            0,
            "counted frame"
        ));
      end
    env.drain();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int total = 0;
      for (int offset = REG_PORT_CNT_CORRECTED; offset <= REG_PORT_CNT_SATURATED; offset += 4) begin
        env.host.read(port_register(p, offset), data);
        total += int'(data);
      end
      env.host.read(port_register(p, REG_PORT_CNT_DAMAGED), data);
      progress($sformatf(
               "port %0d: %0d frames counted once each of %0d, %0d damaged of %0d",
               p,
               total,
               per_port,
               data,
               damaged_expected[p]
               ));
      if (total != per_port)
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "port %0d: %0d frames counted, %0d left", p, total, per_port));
      if (data != damaged_expected[p])
        dmp_tc_report::error(
            env.cycle(), $sformatf(
            "port %0d: CNT_DAMAGED %0d, %0d frames had a bad FCS", p, data, damaged_expected[p]));
    end
  endtask

  task body();
    bit [31:0] data;
    setup();
    env.switcher.drop_errored = 1'b0;
    foreach (env.tx[p]) env.tx[p].stall_percent = 10;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int offset = REG_PORT_CNT_CORRECTED; offset <= REG_PORT_CNT_DAMAGED; offset += 4)
        counters.push_back(port_register(p, offset));
    env.host.write(REG_MAX_RESIDENCE, 32'd4_000);
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.host.write(REG_CAPTURE_THRESHOLD, 32'd8);
    env.host.write(REG_INT_MASK, 32'h3F);

    progress("counters read, cleared and status bits cleared under traffic");
    reading  = 1'b1;
    popping  = 1'b1;
    clearing = 1'b1;
    fork
      reader();
      begin
        fork
          traffic(500, 40);
          begin
            env.wait_cycles(3000);
            env.tod.step_at(env.cycle() + 1, 20_000);
            env.wait_cycles(3000);
            env.tod.step_at(env.cycle() + 1, -7_000);
          end
        join
        env.drain();
        reading = 1'b0;
      end
    join
    env.read_records();

    // The queue fills while counters are read, then the host drains it with records
    // still coming in
    progress("capture queue filled under traffic");
    env.host.write(REG_CAPTURE_THRESHOLD, 32'd1024);
    env.host.write(REG_COMMAND, 32'h1 << COMMAND_CLEAR_COUNTERS);
    last_value.delete();
    reading  = 1'b1;
    popping  = 1'b0;
    clearing = 1'b0;
    fork
      reader();
      begin
        for (int i = 0; i < 150; i++) begin
          for (int p = 0; p < NUM_PORTS; p++)
          void'(env.send(
              p,
              message(
                  4'($urandom_range(0, 3)), 16'($urandom)
              ).octets(),
              '0,
              "event for the queue"
          ));
          if (i == 135) begin
            progress("host pops while the queue is full and records keep coming");
            popping = 1'b1;
          end
          env.wait_cycles(45);
        end
        env.drain();
        env.host.write(REG_CAPTURE_THRESHOLD, 32'd2047);
        env.wait_cycles(200);
        reading = 1'b0;
      end
    join
    env.host.read(REG_CAPTURE_DROP_COUNT, data);
    progress($sformatf(
             "%0d records dropped in all, CAPTURE_DROP_COUNT %0d in this phase",
             env.model.records_dropped,
             data
             ));
    if (env.model.records_dropped == 0) dmp_tc_report::error(env.cycle(), "the queue never filled");
    env.read_records();

    progress("frames counted exactly once");
    env.host.write(REG_INT_STATUS, 32'h3F);
    count_known_frames(24);

    wrap_up();
    measure($sformatf(
            "tc_counters_traffic_reads=%0d clears=%0d status_clears=%0d pops=%0d frames=%0d dropped=%0d",
            reads,
            clears,
            status_clears,
            pops,
            env.model.frames_checked,
            env.model.records_dropped
            ));
  endtask
endclass
