// Capture queue left full: every further record dropped and counted

class tc_top_capture_full extends dmp_tc_top_test;
  localparam int FRAMES_PER_PORT = 150;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    int offered;
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.host.write(REG_INT_MASK, 32'h1 << INT_CAPTURE_DROP);

    // More records than the queue holds, none read
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < FRAMES_PER_PORT; i++) begin
        bit [3:0] message_type = 4'($urandom_range(0, 3));
        void'(env.send(
            p, message(message_type, sequence_of(p, message_type)).octets(), '0, "event"
        ));
      end
    env.drain();
    offered = env.model.records_entered + env.model.records_dropped;
    env.host.read(REG_CAPTURE_LEVEL, data);
    if (data != CAPTURE_DEPTH)
      dmp_tc_report::error(env.cycle(), $sformatf("CAPTURE_LEVEL %0d with a full queue", data));
    env.host.read(REG_CAPTURE_DROP_COUNT, data);
    if (data != offered - CAPTURE_DEPTH)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "CAPTURE_DROP_COUNT %0d, %0d records dropped", data, offered - CAPTURE_DEPTH));
    env.host.read(REG_INT_STATUS, data);
    if (!data[INT_CAPTURE_DROP])
      dmp_tc_report::error(env.cycle(), "INT_STATUS.CAPTURE_DROP not set");
    if (!env.vif.irq) dmp_tc_report::error(env.cycle(), "irq low with CAPTURE_DROP unmasked");

    // Read the full queue back in order
    env.read_records();
    env.read_counters();
    measure($sformatf(
            "tc_capture_full_offered=%0d kept=%0d dropped=%0d read=%0d",
            offered,
            env.model.records_entered,
            env.model.records_dropped,
            env.records.size()
            ));
    if (env.records.size() != CAPTURE_DEPTH)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d records read from a full queue", env.records.size()));
    coverage_note();
  endtask

  function void coverage_note();
    if (env.model.records_dropped != 0) begin
      env.coverage.sample_event(dmp_tc_cover::EVENT_QUEUE_FULL, "queue full");
      env.coverage.sample_event(dmp_tc_cover::EVENT_RECORD_DROPPED, "record dropped");
    end
  endfunction
endclass
