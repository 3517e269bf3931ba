// Age source at its smallest and largest limits and across time steps

class corner_host_age_limits extends dmp_corner_test;
  localparam int SUB = 1010;
  localparam longint STEP_NS = 64'sd10_000_000;

  dmp_ied_frame stream;
  int checks;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // INT_STATUS.QUEUE_AGE and irq, with only the age source enabled
  task expect_age(bit expected, string text);
    bit [31:0] data;
    env.wait_cycles(4);
    env.host.read(REG_INT_STATUS, data);
    checks++;
    if (data[INT_QUEUE_AGE] != expected)
      error($sformatf(
            "%s: INT_STATUS.QUEUE_AGE %0d, expected %0d", text, data[INT_QUEUE_AGE], expected));
    env.wait_cycles(2);
    if (vif.irq !== expected)
      error($sformatf("%s: irq %0d, expected %0d", text, vif.irq, expected));
  endtask

  task set_limit(bit [31:0] limit);
    env.host.write(REG_QUEUE_AGE_LIMIT, limit);
  endtask

  task time_step(longint delta_ns);
    longint cycle;
    settle();
    cycle = vif.cycle + 2;
    env.ptp.add_step(cycle, delta_ns);
    env.wait_until(cycle + 2);
  endtask

  task body();
    bit [31:0] data;
    longint unsigned head;
    longint below;
    stream = make_stream(160);
    subscribe(stream, SUB, 32'd1);
    stall_reader();
    env.host.write(REG_QUEUE_THRESHOLD, 32'h800);
    env.host.write(REG_INT_STATUS, 32'h1F);
    env.host.write(REG_INT_ENABLE, 32'h02);

    // No head, so no age, even with a limit of 0
    set_limit(32'h0);
    expect_age(1'b0, "empty queue, limit 0");
    set_limit(32'hFFFF_FFFF);
    expect_age(1'b0, "empty queue, largest limit");

    // One ALARM at the head
    expect_verdict(2, counters(stream, 32'd1, 32'd1, 32'd0).serialize(), REASON_INITIAL,
                   "TAL-0 frame");
    env.wait_until(sweep_after(SUB, vif.cycle + 100) + QUEUE_VISIBLE_CYCLES + 2);
    env.host.read(REG_QUEUE_LEVEL, data);
    if (data != 1) error($sformatf("QUEUE_LEVEL %0d, expected one ALARM", data));
    expect_age(1'b0, "fresh head, largest limit");
    set_limit(32'h0);
    expect_age(1'b1, "fresh head, limit 0");
    set_limit(32'hFFFF_FFFF);
    expect_age(1'b0, "fresh head, largest limit again");
    note("limits 0 and 0xFFFFFFFF checked");

    // A backward step below the head timestamp makes the difference wrap
    time_step(-STEP_NS);
    expect_age(1'b1, "time stepped back below the head, largest limit");
    time_step(STEP_NS);
    expect_age(1'b0, "time stepped forward again, largest limit");
    head  = env.model.records[env.model.head_index].timestamp;
    below = longint'(env.ptp.tod_ns - head) + 500;
    time_step(-below);
    expect_age(1'b1, "time stepped back to 500 ns below the head, largest limit");
    time_step(below);
    expect_age(1'b0, "time stepped forward again, largest limit");
    note("backward time steps checked");

    // The head leaves, and with it the age
    set_limit(32'h0);
    expect_age(1'b1, "head before the pop, limit 0");
    drain_queue();
    expect_age(1'b0, "queue drained, limit 0");
    set_limit(32'h000F_4240);
    env.host.write(REG_INT_ENABLE, 32'h00);
    env.host.write(REG_QUEUE_THRESHOLD, 32'h1);
    note($sformatf("%0d age checks", checks));
    reader_enabled = 1'b1;
  endtask
endclass
