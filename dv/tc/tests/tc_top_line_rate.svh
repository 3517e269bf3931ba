// Target: corrections to the bit and within 1 ns of the wire, all ports at line rate

class tc_top_line_rate extends dmp_tc_top_test;
  localparam int FRAMES = 2600;
  localparam int ONE_MS = 80_000;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // 64-octet frames back to back: Sync, Delay_Req, Follow_Up and plain frames
  function void fill(int port, int count);
    for (int i = 0; i < count; i++) begin
      int kind = $urandom_range(0, 9);
      dmp_tc_frame frame;
      int residence = $urandom_range(0, ONE_MS);
      dmp_tc_packet packet;
      if (kind < 4) frame = message(MSG_SYNC, sequence_of(port, MSG_SYNC));
      else if (kind < 7) frame = message(MSG_DELAY_REQ, sequence_of(port, MSG_DELAY_REQ));
      else if (kind < 8) frame = message(MSG_FOLLOW_UP, sequence_of(port, MSG_FOLLOW_UP));
      else frame = plain(64);
      frame.correction = kind % 3 == 0 ? 64'($urandom) : 64'h0;
      packet = env.send(port, frame.octets(), only(other_port(port)), "line rate", residence);
    end
  endfunction

  task body();
    setup();
    foreach (env.tx[p]) env.tx[p].stall_percent = 15;
    for (int p = 0; p < NUM_PORTS; p++)
      env.write_link_delay(p, 32'($urandom_range(50, 600)) << 16 | 32'($urandom_range(0, 65535)));

    // E2E first, then P2P with the link delays
    progress("E2E at line rate on every port");
    for (int p = 0; p < NUM_PORTS; p++) fill(p, FRAMES / 2);
    env.wait_cycles(FRAMES / 2 * 54);
    progress("P2P at line rate on every port");
    env.host.write(REG_CTRL, 32'h7);
    for (int p = 0; p < NUM_PORTS; p++) fill(p, FRAMES / 2);
    env.wait_cycles(FRAMES / 2 * 54);
    env.drain(4 * ONE_MS);
    env.read_counters();
    measure($sformatf(
            "tc_line_rate_wire_error_max_ns=%.3f messages=%0d frames=%0d bit_exact_frames=%0d target_ns=1.0",
            env.wire_error_max,
            env.wire_checked,
            env.model.frames_checked,
            env.model.frames_matched
            ));
    if (env.wire_checked < FRAMES)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "only %0d corrections checked against the wire", env.wire_checked));
  endtask
endclass
