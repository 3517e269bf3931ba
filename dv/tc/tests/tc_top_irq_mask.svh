// Each INT_STATUS bit set alone, against each INT_MASK bit

class tc_top_irq_mask extends dmp_tc_top_test;
  int checks;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // irq follows INT_STATUS & INT_MASK, with only status bit i set
  task sweep_masks(int i, string name);
    bit [31:0] data;
    env.host.read(REG_INT_STATUS, data);
    progress($sformatf("INT_STATUS 0x%02h with only %s expected", data, name));
    if (data[5:0] != 6'(1 << i))
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "INT_STATUS 0x%02h, only bit %0d (%s) expected", data, i, name));
    for (int j = 0; j <= INT_W + 1; j++) begin
      bit [5:0] mask = j < INT_W ? 6'(1 << j) : j == INT_W ? 6'h3F : ~6'(1 << i);
      env.host.write(REG_INT_MASK, 32'(mask));
      env.wait_cycles(4);
      checks++;
      if (env.vif.sample.irq != mask[i])
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "irq %0d with INT_STATUS bit %0d (%s) set and INT_MASK 0x%02h",
                             env.vif.sample.irq,
                             i,
                             name,
                             mask
                             ));
    end
    env.host.write(REG_INT_MASK, 32'h0);
    if (i != INT_CAPTURE_LEVEL) env.host.write(REG_INT_STATUS, 32'(1 << i));
  endtask

  task body();
    longint first_cycle;
    dmp_tc_tx_job job;
    dmp_tc_frame frame;
    env.reset(8, first_cycle);
    job = env.send_host(
        2,
        plain(
            40
        ).octets(),
        1'b0,
        1'b0,
        48'h0,
        2'd0,
        1'b1,
        -1.0,
        first_cycle,
        "rest of a cut frame"
    );
    job.sideband.start = 1'b0;
    env.wait_ready();
    env.configure();
    env.host.write(REG_CAPTURE_THRESHOLD, 32'h0);
    env.host.write(REG_RX_CAPTURE_MASK, 32'h0);
    env.wait_cycles(20);
    sweep_masks(INT_RESET_DROP, "RESET_DROP");

    env.tod.step_at(env.cycle() + 2, 3_000);
    env.wait_cycles(10);
    sweep_masks(INT_TOD_STEP, "TOD_STEP");

    void'(env.send_host(
        3,
        message(
            MSG_SYNC, 16'h1
        ).octets(),
        1'b1,
        1'b0,
        48'h0,
        env.model.epoch,
        1'b0,
        -1.0,
        0,
        "Sync with an invalid stamp"
    ));
    env.drain();
    sweep_masks(INT_SATURATED, "SATURATED");

    frame = plain(64);
    frame.fcs_corrupt = 1'b1;
    void'(env.send_host(
        4, frame.octets(), 1'b0, 1'b0, 48'h0, env.model.epoch, 1'b1, -1.0, 0, "frame with a bad FCS"
    ));
    env.drain();
    sweep_masks(INT_DAMAGED, "DAMAGED");

    // Receive records past the queue's depth, with the level bit held off by a threshold of 0
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    for (int i = 0; i < CAPTURE_DEPTH / NUM_PORTS + 2; i++)
      for (int p = 0; p < NUM_PORTS; p++)
        void'(env.send(
            p,
            message(
                MSG_PDELAY_REQ, sequence_of(p, MSG_PDELAY_REQ)
            ).octets(),
            '0,
            "Pdelay_Req for the queue"
        ));
    env.drain();
    sweep_masks(INT_CAPTURE_DROP, "CAPTURE_DROP");

    env.host.write(REG_CAPTURE_THRESHOLD, 32'd1024);
    env.wait_cycles(4);
    sweep_masks(INT_CAPTURE_LEVEL, "CAPTURE_LEVEL");

    env.read_records();
    wrap_up();
    measure($sformatf("tc_irq_mask_checks=%0d", checks));
  endtask
endclass
