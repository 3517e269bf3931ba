// Receive taps driven beat by beat: frames back to back, one-beat frames, gaps of
// MAX_FRAME_GAP, tuser, the extreme latencies and offsets, and writes next to a first beat

class tc_top_tap_edges extends dmp_tc_top_test;
  int frames_driven;
  int records_expected;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  function bit [11:0] port_register(int p, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset);
  endfunction

  task tap_frame(int p, dmp_tc_octets_t octets, int gaps[$] = {}, int tuser_beat = -1,
                 bit [OFFSET_W-1:0] offset = 20'd0, bit record = 1'b0);
    drive_tap(p, octets, gaps, tuser_beat, offset);
    frames_driven++;
    records_expected += int'(record);
  endtask

  function dmp_tc_octets_t one_octet();
    dmp_tc_octets_t octets;
    octets.push_back(8'($urandom));
    return octets;
  endfunction

  // A CTRL, RX_CAPTURE_MASK or DOMAIN write whose access phase is shift cycles after the
  // first beat of a Pdelay_Req, so the frame's record follows the value before or after it
  task write_next_to_first_beat(int p, int shift, bit [11:0] address, bit [31:0] before_value,
                                bit [31:0] after_value, bit record_before, bit record_after);
    bit [31:0] ignored;
    bit error;
    longint first;
    env.host.write(address, before_value);
    env.wait_cycles(12);
    first = env.cycle() + 1 + 4;
    fork
      tap_frame(p, message(MSG_PDELAY_REQ, sequence_of(p, MSG_PDELAY_REQ), 8'd3).octets(), '{4}, -1,
                20'($urandom_range(0, 819_199)), shift < 0 ? record_after : record_before);
      env.host.access_at(first + shift, 1'b1, address, after_value, ignored, error);
    join
    env.wait_cycles(12);
  endtask

  task body();
    bit [31:0] ignored;
    bit error;
    bit [63:0] now;
    longint first;
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.wait_cycles(20);

    progress("three frames back to back, each first beat right after a tlast");
    for (int p = 0; p < NUM_PORTS; p++) begin
      tap_frame(p, message(MSG_SYNC, sequence_of(p, MSG_SYNC)).octets(), '{}, -1, 20'd100, 1'b1);
      tap_frame(p, message(MSG_DELAY_REQ, sequence_of(p, MSG_DELAY_REQ)).octets(), '{}, -1,
                20'd819_199, 1'b1);
      tap_frame(p, plain(61).octets());
      env.wait_cycles(10);
    end

    progress("one-octet frames in consecutive cycles, then a two-octet frame");
    for (int p = 0; p < NUM_PORTS; p += 3) begin
      repeat (5) tap_frame(p, one_octet(), '{}, p == 3 ? 0 : -1);
      tap_frame(p, {one_octet(), one_octet()});
      env.wait_cycles(10);
    end

    progress("gaps of MAX_FRAME_GAP idle cycles inside a frame");
    for (int p = 0; p < NUM_PORTS; p++) begin
      int gaps[$];
      repeat (40) gaps.push_back(0);
      gaps[1+p]  = MAX_FRAME_GAP;
      gaps[12+p] = MAX_FRAME_GAP;
      gaps[25]   = MAX_FRAME_GAP;
      tap_frame(p, message(MSG_PDELAY_RESP, sequence_of(p, MSG_PDELAY_RESP), 8'd0, p % 4).octets(),
                gaps, -1, 20'($urandom_range(0, 819_199)), 1'b1);
      env.wait_cycles(10);
    end

    progress("rx_tuser on the first, a middle and the last beat: stamp kept, no record");
    for (int p = 0; p < NUM_PORTS; p++) begin
      dmp_tc_octets_t octets = message(MSG_SYNC, sequence_of(p, MSG_SYNC)).octets();
      tap_frame(p, octets, '{}, p % 3 == 0 ? 0 : p % 3 == 1 ? 11 : (octets.size() + 1) / 2 - 1);
      env.wait_cycles(10);
    end

    progress("RX_LATENCY at 0xFFFF_FFFF with offsets 0 and 819,199");
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host.write(port_register(p, REG_PORT_RX_LATENCY), 32'hFFFF_FFFF);
      env.wait_cycles(10);
      tap_frame(p, message(MSG_PDELAY_REQ, sequence_of(p, MSG_PDELAY_REQ)).octets(), '{}, -1,
                p % 2 ? 20'd819_199 : 20'd0, 1'b1);
      env.wait_cycles(4);
      env.host.write(port_register(p, REG_PORT_RX_LATENCY), env.rx[p].latency_units);
    end

    // A write in cycle n - 1 is seen by a first beat in n, one in n is not
    progress("RX_LATENCY written in the cycle before and in the cycle of a first beat");
    for (int p = 0; p < NUM_PORTS; p++)
      for (int shift = -1; shift <= 0; shift++) begin
        first = env.cycle() + 1 + 6;
        fork
          tap_frame(p, message(MSG_SYNC, sequence_of(p, MSG_SYNC)).octets(), '{6}, -1, 20'd5_000,
                    1'b1);
          env.host.access_at(first + shift, 1'b1, port_register(p, REG_PORT_RX_LATENCY),
                             32'h00AB_0000 + 32'(p), ignored, error);
        join
        env.wait_cycles(6);
        env.host.write(port_register(p, REG_PORT_RX_LATENCY), env.rx[p].latency_units);
      end

    // Records follow the configuration of the first beat's cycle
    progress("ENABLE, RX_CAPTURE_MASK and DOMAIN written next to a first beat");
    for (int shift = -1; shift <= 1; shift++) begin
      write_next_to_first_beat(0, shift, REG_CTRL, 32'h5, 32'h4, 1'b1, 1'b0);
      write_next_to_first_beat(1, shift, REG_CTRL, 32'h4, 32'h5, 1'b0, 1'b1);
      write_next_to_first_beat(2, shift, REG_RX_CAPTURE_MASK, 32'hF, 32'h3, 1'b1, 1'b0);
      write_next_to_first_beat(3, shift, REG_RX_CAPTURE_MASK, 32'h0, 32'h4, 1'b0, 1'b1);
      write_next_to_first_beat(4, shift, REG_DOMAIN, 32'h000, 32'h105, 1'b1, 1'b0);
      write_next_to_first_beat(5, shift, REG_DOMAIN, 32'h105, 32'h103, 1'b0, 1'b1);
    end
    env.host.write(REG_CTRL, 32'h5);
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.host.write(REG_DOMAIN, 32'h0);

    // The low 48 bits of tod_ns just past 0, so T_in wraps below zero in 64 bits
    progress("T_in across zero after tod_ns[47:0] wraps");
    now = env.tod.value(env.cycle() + 5);
    env.tod.step_at(env.cycle() + 5, longint'(64'h1_0000_0000_0000 - {16'h0, now[47:0]}));
    env.wait_cycles(8);
    fork
      begin
        for (int p = 0; p < NUM_PORTS; p++)
        fork
          automatic int q = p;
          tap_frame(q, message(MSG_SYNC, sequence_of(q, MSG_SYNC)).octets(), '{}, -1, 20'd819_199,
                    1'b1);
        join_none
        wait fork;
      end
    join
    env.wait_cycles(20);

    env.drain();
    env.read_records();
    env.wire_check = 1'b0;
    wrap_up();
    measure($sformatf(
            "tc_tap_edges_frames=%0d stamps=%0d valid=%0d records=%0d",
            frames_driven,
            env.model.stamps_checked,
            env.model.stamps_valid,
            env.records.size()
            ));
    if (env.records.size() != records_expected)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d records read, %0d expected", env.records.size(), records_expected));
  endtask
endclass
