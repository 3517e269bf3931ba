// Forward and backward time steps with event messages in flight on every port

class tc_top_time_step extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // Event messages on every port with residences long enough to span the step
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
            "event across a step",
            $urandom_range(
                200, 3000)
        ));
      end
      env.wait_cycles(150);
    end
  endtask

  task body();
    bit [31:0] data;
    int saturated_before;
    setup();
    env.host.write(REG_INT_MASK, 32'h1 << INT_TOD_STEP);

    progress("forward step of 300 us");
    fork
      traffic(20);
      begin
        env.wait_cycles(1500);
        env.tod.step_at(env.cycle() + 1, 300_000);
        env.coverage.sample_event(dmp_tc_cover::EVENT_TOD_STEP_FORWARD, "step forward");
      end
    join
    env.drain();
    env.host.read(REG_TOD_STEP_COUNT, data);
    env.host.read(REG_TOD_EPOCH, data);
    env.host.read(REG_INT_STATUS, data);
    env.host.write(REG_INT_STATUS, 32'h1 << INT_TOD_STEP);
    saturated_before = env.model.frames_saturated;
    if (saturated_before == 0)
      dmp_tc_report::error(env.cycle(), "no frame saturated across the step");

    progress("backward step of 5 us");
    fork
      traffic(20);
      begin
        env.wait_cycles(1500);
        env.tod.step_at(env.cycle() + 1, -5_000);
        env.coverage.sample_event(dmp_tc_cover::EVENT_TOD_STEP_BACKWARD, "step backward");
      end
    join
    env.drain();
    if (env.model.frames_saturated == saturated_before)
      dmp_tc_report::error(env.cycle(), "no frame saturated across the backward step");

    // Four steps bring the epoch back round to the same value
    progress("four steps close together");
    fork
      traffic(12);
      begin
        env.wait_cycles(800);
        for (int i = 0; i < 4; i++)
        env.tod.step_at(env.cycle() + 1 + 40 * i, i % 2 == 0 ? 1000 : -1000);
      end
    join
    env.drain();

    // A drifting clock inside the range is no step
    progress("tod_ns drifting inside the step range");
    env.wire_check = 1'b0;
    env.tod.drift(env.cycle() + 2, 1.0002);
    traffic(10);
    env.drain();
    if (env.model.steps_seen != env.tod.steps_applied)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%0d steps seen for %0d made", env.model.steps_seen, env.tod.steps_applied));
    wrap_up();
    measure($sformatf(
            "tc_time_step_steps=%0d saturated=%0d frames=%0d",
            env.model.steps_seen,
            env.model.frames_saturated,
            env.model.frames_checked
            ));
  endtask
endclass
