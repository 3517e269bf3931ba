// Step limits at their edges, and steps in the cycles around a first beat and an egress

class tc_top_epoch_edges extends dmp_tc_top_test;
  localparam longint STEP_NS = 2_000;
  int checks;
  int expected_steps;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task read_port(int p, int offset, output bit [31:0] data);
    env.host.read(REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset), data);
  endtask

  // tod_ns moves by exactly increment in one cycle; a step is expected or not
  task increment_case(bit [63:0] increment, bit expect_step, string what);
    bit [31:0] count_before;
    bit [31:0] count_after;
    longint at;
    bit [63:0] natural;
    env.host.read(REG_TOD_STEP_COUNT, count_before);
    at = env.cycle() + 4;
    natural = env.tod.value(at) - env.tod.value(at - 1);
    env.tod.step_at(at, longint'(increment - natural));
    expected_steps += int'(expect_step);
    env.wait_cycles(12);
    env.host.read(REG_TOD_STEP_COUNT, count_after);
    checks++;
    progress(
        $sformatf(
        "increment 0x%016h (%s): %0d steps counted", increment, what, count_after - count_before));
    if (count_after - count_before != 32'(expect_step))
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "increment 0x%016h (%s) counted %0d steps, expected %0d",
                           increment,
                           what,
                           count_after - count_before,
                           expect_step
                           ));
  endtask

  // One-step host Sync whose MAC acceptance a is known; tod_ns steps in cycle a + shift
  task egress_case(int p, int shift, longint size);
    bit [1:0] epoch;
    bit [31:0] corrected_before, saturated_before, corrected_after, saturated_after;
    longint release_cycle;
    longint accept;
    bit expect_saturated = shift <= 0;
    read_port(p, REG_PORT_CNT_CORRECTED, corrected_before);
    read_port(p, REG_PORT_CNT_SATURATED, saturated_before);
    env.read_epoch(epoch);
    release_cycle = env.cycle() + 20;
    accept = release_cycle + DELAY_CYCLES;
    void'(env.send_host(
        p,
        message(
            MSG_SYNC, 16'(100 + shift)
        ).octets(),
        1'b1,
        1'b0,
        env.host_time(),
        epoch,
        1'b1,
        -1.0,
        release_cycle,
        "Sync with a step next to its egress"
    ));
    env.tod.step_at(accept + shift, size);
    expected_steps++;
    env.wait_until(accept + 80);
    read_port(p, REG_PORT_CNT_CORRECTED, corrected_after);
    read_port(p, REG_PORT_CNT_SATURATED, saturated_after);
    checks++;
    progress($sformatf(
             "port %0d: step of %0d ns in cycle a + (%0d), corrected %0d, saturated %0d",
             p,
             size,
             shift,
             corrected_after - corrected_before,
             saturated_after - saturated_before
             ));
    if (env.tx[p].frame.accept_cycle != accept)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d: the MAC took the first beat in cycle %0d, not %0d",
                           p,
                           env.tx[p].frame.accept_cycle,
                           accept
                           ));
    if (saturated_after - saturated_before != 32'(expect_saturated) ||
        corrected_after - corrected_before != 32'(!expect_saturated))
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d: step in cycle a + (%0d) gave %0d corrected and %0d saturated",
                           p,
                           shift,
                           corrected_after - corrected_before,
                           saturated_after - saturated_before
                           ));
  endtask

  // Sync into a tap whose first beat comes in cycle n; tod_ns steps in cycle n + shift
  task ingress_case(int p, int shift, longint size);
    bit [1:0] epoch;
    bit [1:0] expected;
    dmp_tc_packet packet = new("Sync with a step next to its first beat");
    longint first;
    env.read_epoch(epoch);
    first = env.cycle() + 20;
    packet.octets = message(MSG_SYNC, 16'(200 + shift)).octets();
    packet.destinations = only(other_port(p));
    packet.exact_cycle = first;
    packet.residence = 100;
    env.send_packet(p, packet);
    env.tod.step_at(first + shift, size);
    expected_steps++;
    env.wait_until(first + 400);
    expected = shift <= 0 ? epoch + 2'd1 : epoch;
    checks++;
    progress($sformatf(
             "port %0d: step in cycle n + (%0d), stamp epoch %0d, expected %0d",
             p,
             shift,
             packet.stamp.epoch,
             expected
             ));
    if (packet.rx_first_cycle != first)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "port %0d: first beat in cycle %0d, not %0d", p, packet.rx_first_cycle, first));
    if (!packet.stamp_seen || !packet.stamp.valid || packet.stamp.epoch != expected)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d: step in cycle n + (%0d) gave stamp epoch %0d (valid %0d), expected %0d",
                           p,
                           shift,
                           packet.stamp.epoch,
                           packet.stamp.valid,
                           expected
                           ));
  endtask

  task body();
    longint at;
    bit [31:0] count_before;
    bit [31:0] count_after;
    bit [31:0] ignored;
    bit error;
    setup();
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b1;

    progress("increments at the edges of the reset range 10 to 15");
    increment_case(64'd9, 1'b1, "one under TOD_STEP_MIN");
    increment_case(64'd10, 1'b0, "TOD_STEP_MIN");
    increment_case(64'd15, 1'b0, "TOD_STEP_MAX");
    increment_case(64'd16, 1'b1, "one over TOD_STEP_MAX");
    increment_case(64'd0, 1'b1, "no movement");
    increment_case(64'h1_0000_000C, 1'b1, "12 ns plus 2^32");
    increment_case(64'hFFFF_FFFF_FFFF_FFFF, 1'b1, "1 ns back");

    progress("increments against the widest range, 0 to 0xFFFF_FFFF");
    env.host.write(REG_TOD_STEP_MIN, 32'd0);
    env.host.write(REG_TOD_STEP_MAX, 32'hFFFF_FFFF);
    increment_case(64'd0, 1'b0, "no movement");
    increment_case(64'hFFFF_FFFF, 1'b0, "TOD_STEP_MAX");
    increment_case(64'h1_0000_0000, 1'b1, "2^32");
    increment_case(64'h8000_0000_0000_0000, 1'b1, "2^63");
    increment_case(64'hFFFF_FFFF_FFFF_FFFF, 1'b1, "1 ns back");
    increment_case(64'hFFFF_FFFF_0000_000C, 1'b1, "12 ns minus 2^32");

    // Every cycle from w + 1 to the cycle of the second write is a step
    progress("TOD_STEP_MIN above every increment for 40 cycles");
    env.host.read(REG_TOD_STEP_COUNT, count_before);
    at = env.cycle() + 4;
    env.host.access_at(at, 1'b1, REG_TOD_STEP_MIN, 32'hFFFF_FFFF, ignored, error);
    env.host.access_at(at + 40, 1'b1, REG_TOD_STEP_MIN, 32'd10, ignored, error);
    env.host.write(REG_TOD_STEP_MAX, 32'd15);
    env.wait_cycles(6);
    env.host.read(REG_TOD_STEP_COUNT, count_after);
    checks++;
    expected_steps += 40;
    if (count_after - count_before != 40)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%0d steps counted in 40 cycles with every increment a step", count_after - count_before
          ));
    env.host.read(REG_TOD_EPOCH, count_after);

    progress("steps in the cycles around the MAC's acceptance a");
    for (int shift = -2; shift <= 2; shift++) begin
      egress_case(shift + 2, shift, STEP_NS);
      egress_case(shift + 3, shift, -STEP_NS);
    end

    progress("steps in the cycles around a tap's first beat n");
    for (int shift = -1; shift <= 1; shift++) begin
      ingress_case(shift + 1, shift, STEP_NS);
      ingress_case(shift + 5, shift, -STEP_NS);
    end

    wrap_up();
    measure($sformatf(
            "tc_epoch_edges_checks=%0d steps=%0d saturated=%0d corrected=%0d",
            checks,
            env.model.steps_seen,
            env.model.frames_saturated,
            env.model.frames_corrected
            ));
    if (env.model.steps_seen != expected_steps)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "the model saw %0d steps, %0d were made", env.model.steps_seen, expected_steps));
  endtask
endclass
