// Exact cycles in which reads show a counted frame, a step and a sticky bit, and irq after them

class tc_top_event_timing extends dmp_tc_top_test;
  localparam int BEATS = 32;
  localparam int COUNT_DELAY = 3;
  localparam int STATUS_WINDOW = 3;
  int checks;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  function bit [11:0] port_register(int p, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset);
  endfunction

  // A read of INT_STATUS in cycle n, and irq in cycle n + 1 from that value and INT_MASK
  task status_at(longint cycle, bit [5:0] mask, output bit [31:0] data);
    bit error;
    env.host.access_at(cycle, 1'b0, REG_INT_STATUS, 32'h0, data, error);
    env.wait_cycles(1);
    checks++;
    if (env.vif.sample.cycle != cycle + 1)
      dmp_tc_report::error(env.cycle(), "irq sampled in the wrong cycle");
    if (env.vif.sample.irq != |(data[5:0] & mask))
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "irq is %0d in cycle %0d after INT_STATUS read 0x%02h in cycle %0d with INT_MASK 0x%02h",
                           env.vif.sample.irq,
                           cycle + 1,
                           data,
                           cycle,
                           mask
                           ));
  endtask

  // One host frame on port p whose tlast leaves in a known cycle L; the counter is read with
  // its access phase in L + count_shift and INT_STATUS in L + status_shift
  task frame_case(int p, string what, bit [11:0] offset, int status_bit, dmp_tc_frame frame,
                  bit one_step, bit stamp_valid, int count_shift, int status_shift);
    bit [31:0] count_before;
    bit [31:0] count_now;
    bit [31:0] count_expected;
    bit [31:0] status;
    bit error;
    longint release_cycle;
    longint last;
    env.host.write(REG_INT_STATUS, 32'h3F);
    env.host.read(port_register(p, offset), count_before);
    release_cycle = env.cycle() + 20;
    last = release_cycle + DELAY_CYCLES + BEATS - 1;
    void'(env.send_host(
        p,
        frame.octets(),
        one_step,
        1'b0,
        env.host_time(),
        env.model.epoch,
        stamp_valid,
        -1.0,
        release_cycle,
        what
    ));
    if (status_bit >= 0 && status_shift < count_shift)
      status_at(last + status_shift, 6'h3F, status);
    env.host.access_at(last + count_shift, 1'b0, port_register(p, offset), 32'h0, count_now, error);
    if (status_bit >= 0 && status_shift > count_shift)
      status_at(last + status_shift, 6'h3F, status);
    env.wait_cycles(10);
    checks++;
    progress($sformatf(
             "port %0d, %s: tlast left in cycle %0d, counter %0d -> %0d in cycle %0d",
             p,
             what,
             env.tx[p].frame.accept_cycle + BEATS - 1,
             count_before,
             count_now,
             last + count_shift
             ));
    if (env.tx[p].frame.accept_cycle + BEATS - 1 != last)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d: the tlast left in cycle %0d, not %0d",
                           p,
                           env.tx[p].frame.accept_cycle + BEATS - 1,
                           last
                           ));
    count_expected = count_shift >= COUNT_DELAY ? count_before + 1 : count_before;
    if (count_now != count_expected)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d, %s: counter 0x%03h reads %0d %0d cycles after the tlast left, expected %0d",
                           p,
                           what,
                           port_register(
                               p, offset
                           ),
                           count_now,
                           count_shift,
                           count_expected
                           ));
    if (status_bit >= 0 && status_shift >= STATUS_WINDOW && !status[status_bit])
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d, %s: INT_STATUS 0x%02h %0d cycles after the tlast left, bit %0d expected",
                           p,
                           what,
                           status,
                           status_shift,
                           status_bit
                           ));
  endtask

  task body();
    dmp_tc_frame frame;
    bit [31:0] data;
    setup();
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b1;
    env.host.write(REG_INT_MASK, 32'h3F);

    // Each port pair reads the counter at another distance from the tlast: first at L + 3,
    // last before it at L + 1 and L + 2, and at L + 5 after INT_STATUS at L + 3
    progress("frame counters 1 to 5 cycles after the tlast leaves");
    for (int p = 0; p < NUM_PORTS; p += 2) begin
      int count_shift;
      int status_shift;
      case (p / 2)
        0: begin
          count_shift  = 3;
          status_shift = 5;
        end
        1: begin
          count_shift  = 1;
          status_shift = 3;
        end
        2: begin
          count_shift  = 2;
          status_shift = 4;
        end
        default: begin
          count_shift  = 5;
          status_shift = 3;
        end
      endcase
      frame_case(p, "plain frame", REG_PORT_CNT_UNCHANGED, -1, plain(64), 1'b0, 1'b1, count_shift,
                 status_shift);
      frame_case(p + 1, "one-step Sync", REG_PORT_CNT_CORRECTED, -1, message(MSG_SYNC, 16'(p)),
                 1'b1, 1'b1, count_shift, status_shift);
      frame_case(p, "Sync with an invalid stamp", REG_PORT_CNT_SATURATED, INT_SATURATED, message(
                 MSG_SYNC, 16'(p + 1)), 1'b1, 1'b0, count_shift, status_shift);
      frame = plain(64);
      frame.fcs_corrupt = 1'b1;
      frame_case(p + 1, "frame with a bad FCS", REG_PORT_CNT_DAMAGED, INT_DAMAGED, frame, 1'b0,
                 1'b1, count_shift, status_shift);
    end

    // The step is shown by s + 3; irq follows what each read shows by one cycle
    progress("INT_STATUS.TOD_STEP and TOD_STEP_COUNT read 0 to 3 cycles after a step");
    for (int shift = 0; shift <= 3; shift++)
      for (int mask = 0; mask < 2; mask++) begin
        longint step_cycle;
        bit [31:0] count_before;
        bit [31:0] count_now;
        bit error;
        env.host.write(REG_INT_STATUS, 32'h3F);
        env.host.write(REG_INT_MASK, mask ? 32'h08 : 32'h00);
        env.host.read(REG_TOD_STEP_COUNT, count_before);
        step_cycle = env.cycle() + 10;
        env.tod.step_at(step_cycle, 1_000);
        if (mask) status_at(step_cycle + shift, 6'h08, data);
        else
          env.host.access_at(step_cycle + shift, 1'b0, REG_TOD_STEP_COUNT, 32'h0, count_now, error);
        env.wait_cycles(8);
        progress($sformatf(
                 "step in cycle %0d, %s read in cycle %0d: 0x%08h",
                 step_cycle,
                 mask ? "INT_STATUS" : "TOD_STEP_COUNT",
                 step_cycle + shift,
                 mask ? data : count_now - count_before
                 ));
        if (shift == 3 && mask && !data[INT_TOD_STEP])
          dmp_tc_report::error(env.cycle(), "INT_STATUS.TOD_STEP not shown 3 cycles after a step");
        if (shift == 3 && !mask && count_now != count_before + 1)
          dmp_tc_report::error(env.cycle(), "TOD_STEP_COUNT not shown 3 cycles after a step");
      end

    wrap_up();
    measure($sformatf(
            "tc_event_timing_checks=%0d frames=%0d steps=%0d",
            checks,
            env.model.frames_checked,
            env.model.steps_seen
            ));
  endtask
endclass
