// Resets in mid-traffic, each with an APB access in the first cycle after reset

class tc_top_reset_access extends dmp_tc_top_test;
  localparam int ROUNDS = 6;
  int lost_frames;
  int register_checks;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  function bit [11:0] port_register(int p, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset);
  endfunction

  // Long frames of every kind keep the taps, the streams and the MACs inside a frame
  task traffic(int frames);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < frames; i++) begin
        dmp_tc_frame frame = i % 3 == 2 ? plain(
            $urandom_range(200, 400)
        ) : message(
            4'($urandom_range(
                0, 3
            )),
            16'($urandom),
            8'd0,
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                100, 400)
        );
        void'(env.send(p, frame.octets(), only(other_port(p)), "long", $urandom_range(0, 300)));
      end
  endtask

  // Registers away from their reset values, so that a reset has something to undo
  task write_patterns();
    env.host.write(REG_DOMAIN, 32'h0A5);
    env.host.write(REG_MAX_RESIDENCE, 32'd9_000_000);
    env.host.write(REG_TOD_STEP_MIN, 32'd11);
    env.host.write(REG_TOD_STEP_MAX, 32'd14);
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.host.write(REG_INT_MASK, 32'h3F);
    env.host.write(REG_CAPTURE_THRESHOLD, 32'd5);
    for (int p = 0; p < NUM_PORTS; p++) env.write_link_delay(p, 32'h100 * (p + 1));
  endtask

  function bit [31:0] reset_value(bit [11:0] address);
    case (address)
      REG_ID: return ID_VALUE;
      REG_CTRL: return 32'h4;
      REG_MAX_RESIDENCE: return 32'd10_000_000;
      REG_TOD_STEP_MIN: return 32'd10;
      REG_TOD_STEP_MAX: return 32'd15;
      REG_RX_CAPTURE_MASK: return 32'hC;
      REG_CAPTURE_THRESHOLD: return 32'd1;
      default: return 32'h0;
    endcase
  endfunction

  task expect_value(bit [11:0] address, bit [31:0] expected, string when);
    bit [31:0] data;
    env.host.read(address, data);
    register_checks++;
    if (data != expected)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "0x%03h reads 0x%08h %s, expected 0x%08h", address, data, when, expected
                           ));
  endtask

  // The access in cycle r, a different kind in every round
  task first_access(int round, longint first_cycle, output bit [11:0] written);
    bit [31:0] data;
    bit error;
    bit [11:0] address;
    bit write = 1'b0;
    bit [31:0] value = 32'h0;
    written = 12'hFFF;
    case (round % ROUNDS)
      0: address = port_register(round % NUM_PORTS, REG_PORT_CNT_UNCHANGED);
      1: address = REG_CAPTURE_WORD3;
      2: address = REG_INT_STATUS;
      3: begin
        address = REG_MAX_RESIDENCE;
        write   = 1'b1;
        value   = 32'd123_456;
      end
      4: begin
        address = REG_COMMAND;
        write   = 1'b1;
        value   = 32'h3;
      end
      default: begin
        address = port_register(round % NUM_PORTS, REG_PORT_LINK_DELAY);
        write   = 1'b1;
        value   = 32'hDEAD_BEEF;
      end
    endcase
    env.host.access_at(first_cycle, write, address, value, data, error);
    env.coverage.sample_event(dmp_tc_cover::EVENT_FIRST_CYCLE_ACCESS, "first cycle access");
    progress($sformatf(
             "%s of 0x%03h in the first cycle after reset: data 0x%08h, pslverr %0d",
             write ? "write" : "read",
             address,
             write ? value : data,
             error
             ));
    if (error)
      dmp_tc_report::error(env.cycle(), "pslverr on the access in the first cycle after reset");
    if (!write && data != 0)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "0x%03h reads 0x%08h in the first cycle after reset", address, data));
    if (write && address != REG_COMMAND) begin
      written = address;
      expect_value(address, value, "after a write in the first cycle after reset");
    end
  endtask

  // Every read-write register back at its reset value, and the queue and counters empty
  task check_reset_values(bit [11:0] written);
    bit [11:0] globals[] = '{
        REG_ID,
        REG_CTRL,
        REG_DOMAIN,
        REG_MAX_RESIDENCE,
        REG_TOD_STEP_MIN,
        REG_TOD_STEP_MAX,
        REG_RX_CAPTURE_MASK,
        REG_INT_MASK,
        REG_CAPTURE_THRESHOLD,
        REG_CAPTURE_LEVEL,
        REG_CAPTURE_DROP_COUNT,
        REG_TOD_STEP_COUNT,
        REG_TOD_EPOCH,
        REG_CAPTURE_WORD3
    };
    foreach (globals[i])
      if (globals[i] != written) expect_value(globals[i], reset_value(globals[i]), "after reset");
    for (int p = 0; p < NUM_PORTS; p++)
      for (int offset = REG_PORT_RX_LATENCY; offset <= REG_PORT_LINK_DELAY; offset += 4)
        if (port_register(p, offset) != written)
          expect_value(port_register(p, offset), 32'h0, "after reset");
  endtask

  // Frames that came in before RX_LATENCY was written again carry stamps made with a latency
  // of 0, as specified, so the wire check of their correction does not apply
  function void forget_wire_times(longint before_cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (env.rx[p].current != null && env.rx[p].current.rx_first_cycle >= 0 &&
          env.rx[p].current.rx_first_cycle < before_cycle)
        env.rx[p].current.rx_wire_ps = -1.0;
      foreach (env.switcher.waiting[p][i])
      if (env.switcher.waiting[p][i].rx_first_cycle < before_cycle)
        env.switcher.waiting[p][i].rx_wire_ps = -1.0;
      foreach (env.switcher.scheduled[p][release_cycle])
      foreach (env.switcher.scheduled[p][release_cycle][i])
      forget_job(env.switcher.scheduled[p][release_cycle][i], before_cycle);
      foreach (env.switcher.fifo[p][i]) forget_job(env.switcher.fifo[p][i], before_cycle);
      if (env.switcher.current[p] != null) forget_job(env.switcher.current[p], before_cycle);
    end
  endfunction

  function void forget_job(dmp_tc_tx_job job, longint before_cycle);
    if (job.source != null && job.source.rx_first_cycle < before_cycle) job.ingress_wire_ps = -1.0;
  endfunction

  // A MAC that holds tready low after reset keeps the abort beat offered
  task stall_after_reset(int p, longint first_cycle, int cycles);
    while (env.cycle() < first_cycle) env.wait_cycles(1);
    repeat (cycles) begin
      #1;
      env.vif.tx_out_tready[p] = 1'b0;
      env.wait_cycles(1);
    end
  endtask

  task body();
    longint first_cycle;
    bit [11:0] written;
    int lost[NUM_PORTS];
    bit [31:0] data;
    setup();
    foreach (env.tx[p]) env.tx[p].stall_percent = 5;
    write_patterns();

    for (int round = 0; round < ROUNDS; round++) begin
      traffic(10);
      env.wait_cycles($urandom_range(800, 2500));
      progress($sformatf("round %0d: reset in mid-traffic", round));
      foreach (env.tx[p]) env.tx[p].check_underrun = 1'b0;
      env.reset($urandom_range(1, 6), first_cycle);

      // Count after the models have seen the reset edge
      #1;
      for (int p = 0; p < NUM_PORTS; p++)
      if (env.switcher.current[p] != null && env.switcher.current[p].lost) begin
        lost[p]++;
        lost_frames++;
      end
      fork
        stall_after_reset(round % NUM_PORTS, first_cycle, 12);
      join_none
      first_access(round, first_cycle, written);
      check_reset_values(written);
      env.configure();
      forget_wire_times(env.cycle());
      write_patterns();
      env.wait_cycles(200);
      foreach (env.tx[p]) env.tx[p].check_underrun = 1'b1;

      // Every stream that was inside a frame drops exactly one fragment
      env.drain(300_000);
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.host.read(port_register(p, REG_PORT_CNT_RESET_DROP), data);
        if (data != (lost[p] != 0))
          dmp_tc_report::error(env.cycle(), $sformatf(
                               "round %0d port %0d: CNT_RESET_DROP %0d, %0d frames cut by the reset",
                               round,
                               p,
                               data,
                               lost[p] != 0
                               ));
        lost[p] = 0;
      end
      env.read_records();
    end
    wrap_up();
    measure($sformatf(
            "tc_reset_access_rounds=%0d fragments=%0d cut_frames=%0d register_checks=%0d frames=%0d",
            ROUNDS,
            env.model.fragments_dropped,
            lost_frames,
            register_checks,
            env.model.frames_checked
            ));
    if (env.model.fragments_dropped != lost_frames)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%0d fragments dropped, %0d frames cut", env.model.fragments_dropped, lost_frames));
  endtask
endclass
