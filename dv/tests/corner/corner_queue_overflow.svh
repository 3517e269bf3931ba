// Event queue overflow and recovery

class corner_queue_overflow extends dmp_corner_test;
  localparam int STREAMS = 32;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    dmp_ied_frame streams[STREAMS];
    dmp_ied_frame frame;
    bit [31:0] value;
    int sq_num;
    int raised;
    int read_before;

    // TAL-0 streams, so every later frame is late and raises ALARM and CLEAR
    for (int i = 0; i < STREAMS; i++) begin
      streams[i] = make_stream(60 + i, i[0]);
      streams[i].gocb_ref = $sformatf("Q%0d/LLN0$GO$g", i);
      streams[i].dat_set = "Q/LLN0$d";
      streams[i].num_entries = 1;
      subscribe(streams[i], 160 + i, 32'd1);
    end
    env.host.write(REG_INT_STATUS, 32'h1F);
    env.host.write(REG_INT_ENABLE, 32'h04);
    note($sformatf("%0d streams subscribed, host stalled", STREAMS));

    // Fill the queue past its 2,048 records
    while (env.model.records.size() < QUEUE_RECORDS + 300) begin
      sq_num++;
      for (int i = 0; i < STREAMS; i++) begin
        frame = counters(streams[i], 32'd1, 32'(sq_num), 32'd0);
        send_frame(i % NUM_PORTS, frame);
      end
      env.wait_taps_idle();
      if (sq_num % 8 == 0)
        note($sformatf("%0d frames sent, %0d records raised", frames_sent, env.model.records.size()
             ));
    end

    // Let the sweeper flag every stream, so that nothing more is raised
    quiesce(NUM_SUBS + 64);
    raised = env.model.records.size();
    note($sformatf("%0d records raised, %0d dropped by the model", raised, env.model.drop_count));
    if (irq_level() !== 1'b1) error("irq low with QUEUE_OVERFLOW enabled after an overflow");
    env.host.read(REG_QUEUE_LEVEL, value);
    if (value != QUEUE_RECORDS)
      error($sformatf("QUEUE_LEVEL %0d, expected %0d", value, QUEUE_RECORDS));
    env.host.read(REG_QUEUE_DROP_COUNT, value);
    if (value != raised - QUEUE_RECORDS)
      error($sformatf("QUEUE_DROP_COUNT %0d, expected %0d", value, raised - QUEUE_RECORDS));
    env.host.read(REG_INT_STATUS, value);
    if (!value[INT_QUEUE_OVERFLOW]) error("INT_STATUS.QUEUE_OVERFLOW is clear after drops");

    // The kept records are the first 2,048 raised
    drain_queue();
    if (records_read.size() != QUEUE_RECORDS)
      error($sformatf("%0d records read, expected %0d", records_read.size(), QUEUE_RECORDS));
    env.host.read(REG_QUEUE_LEVEL, value);
    if (value != 0) error($sformatf("QUEUE_LEVEL %0d after the drain", value));
    env.host.write(REG_INT_STATUS, 32'h04);
    env.wait_cycles(3);
    if (irq_level() !== 1'b0) error("irq high after QUEUE_OVERFLOW was cleared");
    note($sformatf("%0d records read after the overflow", records_read.size()));

    // Recovery: every stream is flagged, so a frame gives one CLEAR
    read_before = records_read.size();
    sq_num++;
    for (int i = 0; i < STREAMS; i++) begin
      frame = counters(streams[i], 32'd1, 32'(sq_num), 32'd60_000);
      send_frame(i % NUM_PORTS, frame);
    end
    quiesce(16);
    drain_queue();
    if (records_read.size() - read_before != STREAMS)
      error($sformatf(
            "%0d records after recovery, expected %0d", records_read.size() - read_before, STREAMS
            ));
    env.host.read(REG_QUEUE_DROP_COUNT, value);
    if (value != raised - QUEUE_RECORDS)
      error($sformatf("QUEUE_DROP_COUNT %0d after recovery", value));
    env.host.write(REG_CTRL, 32'h1);
    env.host.read(REG_QUEUE_DROP_COUNT, value);
    if (value != 0) error($sformatf("QUEUE_DROP_COUNT %0d after COUNT_CLEAR", value));
    env.host.write(REG_INT_ENABLE, 32'h00);
  endtask

  function bit irq_level();
    return vif.irq;
  endfunction
endclass
