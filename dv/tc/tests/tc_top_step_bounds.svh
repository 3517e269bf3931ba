// Step bounds at an odd TOD_STEP_MIN, and a carry into bit 32 of tod_ns that is no step

class tc_top_step_bounds extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // Event messages on every port, forwarded with some residence
  task traffic(int rounds);
    for (int i = 0; i < rounds; i++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit [3:0] message_type = 4'($urandom_range(0, 3));
        void'(env.send(
            p,
            message(
                message_type, sequence_of(p, message_type), 8'd0, i % 4
            ).octets(),
            only(
                other_port(p)
            ),
            "event",
            $urandom_range(
                100, 1500)
        ));
      end
      env.wait_cycles(60);
    end
  endtask

  task body();
    bit [31:0] count_before;
    bit [31:0] data;
    bit [63:0] now;
    longint distance;
    setup();

    // Increments alternate between 12 ns and 13 ns, so a minimum of 13 makes every
    // 12 ns increment a step, and a minimum of 12 none
    progress("TOD_STEP_MIN of 13 for 40 cycles");
    env.host.read(REG_TOD_STEP_COUNT, count_before);
    env.host.write(REG_TOD_STEP_MIN, 32'd13);
    env.wait_cycles(40);
    env.host.write(REG_TOD_STEP_MIN, 32'd10);
    env.wait_cycles(4);
    env.host.read(REG_TOD_STEP_COUNT, data);
    progress($sformatf("%0d steps below the minimum", data - count_before));
    if (data - count_before < 15)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%0d steps with 12 ns increments below a minimum of 13", data - count_before));
    env.host.read(REG_TOD_EPOCH, data);

    // Jump to 2 us count_before the carry out of the low 32 bits, then run across it
    progress("forward step to 2 us count_before tod_ns carries into bit 32");
    now = env.tod.value(env.cycle() + 4);
    distance = longint'(64'h1_0000_0000 - {32'h0, now[31:0]});
    env.tod.step_at(env.cycle() + 4, distance - 2_000);
    env.wait_cycles(8);
    env.host.read(REG_TOD_STEP_COUNT, count_before);
    traffic(8);
    env.drain();
    now = env.tod.value(env.cycle());
    progress($sformatf("tod_ns now 0x%016h", now));
    if (now[31:0] > 32'h0100_0000)
      dmp_tc_report::error(env.cycle(), "tod_ns did not carry into bit 32");
    env.host.read(REG_TOD_STEP_COUNT, data);
    if (data != count_before)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d steps counted across the carry into bit 32", data - count_before));
    env.host.read(REG_TOD_EPOCH, data);

    wrap_up();
    measure($sformatf(
            "tc_step_bounds_steps=%0d saturated=%0d corrected=%0d",
            env.tod.steps_applied,
            env.model.frames_saturated,
            env.model.frames_corrected
            ));
  endtask
endclass
