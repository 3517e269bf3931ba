// The shortest frames on the transmit streams, lengths next to the end of the correctionField,
// and configuration writes inside a frame

class tc_top_short_frames extends dmp_tc_top_test;
  int frames_sent;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  function bit [11:0] port_register(int p, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset);
  endfunction

  function dmp_tc_octets_t random_octets(int count);
    dmp_tc_octets_t octets;
    repeat (count) octets.push_back(8'($urandom));
    return octets;
  endfunction

  // A Sync whose stream length is exactly length octets, FCS included when fcs is set
  function dmp_tc_octets_t sync_of_length(int tags, int length, bit fcs);
    dmp_tc_frame frame = message(MSG_SYNC, 16'(frames_sent), 8'd0, tags);
    frame.min_length = 0;
    frame.fcs = fcs;
    frame.truncate = length - (fcs ? FCS_OCTETS : 0);
    return frame.octets();
  endfunction

  task host_frame(int p, dmp_tc_octets_t octets, int tuser_beat = -1, bit one_step = 1'b1,
                  string kind = "short host frame");
    dmp_tc_tx_job job = env.send_host(
        p, octets, one_step, 1'b1, env.host_time(), env.model.epoch, 1'b1, -1.0, 0, kind
    );
    job.tuser_beat = tuser_beat;
    frames_sent++;
  endtask

  // A one-step Sync from switch port q released in a known cycle c, with a write whose access
  // phase is shift cycles after c; the frame must use the configuration of cycle c
  task write_inside(int p, int q, int shift, bit [11:0] address, bit [31:0] value);
    bit [31:0] ignored;
    bit error;
    longint release_cycle = env.cycle() + 10;
    dmp_tc_tx_job job = env.send_host(
        p,
        message(
            MSG_SYNC, 16'(frames_sent), 8'd2, 3
        ).octets(),
        1'b1,
        1'b1,
        env.host_time(),
        env.model.epoch,
        1'b1,
        -1.0,
        release_cycle,
        "Sync with a write inside it"
    );
    job.sideband.ingress_port = 4'(q);
    frames_sent++;
    env.host.access_at(release_cycle + shift, 1'b1, address, value, ignored, error);
    env.wait_cycles(60);
    if (job.in_first_cycle != release_cycle)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "port %0d: first beat in cycle %0d, not %0d", p, job.in_first_cycle, release_cycle));
  endtask

  task body();
    setup();
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b1;
    env.switcher.drop_errored = 1'b0;

    progress("FCS on the stream: frames of 5 to 24 octets, good, bad FCS and tuser");
    for (int length = 5; length <= 24; length++) begin
      dmp_tc_octets_t good = append_fcs(random_octets(length - FCS_OCTETS));
      dmp_tc_octets_t bad = good;
      bad[length-1] ^= 8'h01;
      host_frame(length % NUM_PORTS, good);
      host_frame((length + 1) % NUM_PORTS, bad);
      host_frame((length + 2) % NUM_PORTS, good, (length + 1) / 2 - 1);
      host_frame((length + 3) % NUM_PORTS, good, 0);
    end
    env.drain();

    // Corrected only when the stream holds the correctionField and four more octets
    progress("Sync frames one short of, at and one past the correctionField and FCS");
    for (int tags = 0; tags < 4; tags++) begin
      int needed = 14 + (tags[0] ? 4 : 0) + (tags[1] ? 6 : 0) + HEADER_CORRECTION + 8 + FCS_OCTETS;
      for (int length = needed - 1; length <= needed + 1; length++) begin
        host_frame(length % NUM_PORTS, sync_of_length(tags, length, 1'b1), -1, 1'b1,
                   "Sync cut next to its correctionField");
        void'(env.send(
            tags,
            sync_of_length(
                tags, length, 1'b1
            ),
            only(
                4 + tags
            ),
            "Sync cut next to its correctionField"
        ));
        frames_sent++;
      end
    end
    env.drain();

    progress("no FCS on the stream: frames of 1 to 12 octets and Sync at the correctionField end");
    env.write_ctrl(1'b1, 1'b0, 1'b0);
    for (int length = 1; length <= 12; length++) begin
      host_frame(length % NUM_PORTS, random_octets(length));
      host_frame((length + 3) % NUM_PORTS, random_octets(length), (length - 1) / 2);
    end
    for (int tags = 0; tags < 4; tags++) begin
      int needed = 14 + (tags[0] ? 4 : 0) + (tags[1] ? 6 : 0) + HEADER_CORRECTION + 8;
      for (int length = needed - 1; length <= needed; length++)
      host_frame((tags + length) % NUM_PORTS, sync_of_length(tags, length, 1'b0), -1, 1'b1,
                 "Sync cut at its correctionField");
    end
    env.drain();

    progress("ENABLE 0: short frames and tuser pass as they came");
    env.write_ctrl(1'b0, 1'b0, 1'b1);
    for (int length = 1; length <= 8; length++) begin
      host_frame(length % NUM_PORTS, random_octets(length), length % 2 ? 0 : -1);
      host_frame((length + 4) % NUM_PORTS, sync_of_length(length % 4, 40 + length, 1'b1),
                 length % 3 == 0 ? 1 : -1);
    end
    env.drain();

    // Writes 1 and 6 cycles after the first beat, inside the frame, must not reach it
    progress("P2P: LINK_DELAY, MODE, DOMAIN, FCS_PRESENT and TX_LATENCY written inside a frame");
    env.write_ctrl(1'b1, 1'b1, 1'b1);
    for (int q = 0; q < NUM_PORTS; q++) env.write_link_delay(q, 32'h0001_0000 * (q + 1));
    for (int shift = 0; shift <= 6; shift += 6) begin
      write_inside(0, 5, shift, port_register(5, REG_PORT_LINK_DELAY), 32'h0777_0000);
      env.write_link_delay(5, 32'h0006_0000);
      write_inside(1, 6, shift, REG_CTRL, 32'h5);
      env.host.write(REG_CTRL, 32'h7);
      write_inside(2, 7, shift, REG_DOMAIN, 32'h101);
      env.host.write(REG_DOMAIN, 32'h0);
      write_inside(3, 4, shift, REG_CTRL, 32'h3);
      env.host.write(REG_CTRL, 32'h7);
      write_inside(4, 3, shift, port_register(4, REG_PORT_TX_LATENCY), 32'h00FF_0000);
      env.host.write(port_register(4, REG_PORT_TX_LATENCY), env.tx[4].latency_units);
      write_inside(5, 2, shift, REG_MAX_RESIDENCE, 32'd1);
      env.host.write(REG_MAX_RESIDENCE, 32'd10_000_000);
      write_inside(6, 1, shift, REG_CTRL, 32'h6);
      env.host.write(REG_CTRL, 32'h7);
    end
    env.drain();

    wrap_up();
    measure($sformatf(
            "tc_short_frames_frames=%0d checked=%0d corrected=%0d damaged=%0d",
            frames_sent,
            env.model.frames_checked,
            env.model.frames_corrected,
            env.model.frames_damaged
            ));
    if (env.model.frames_checked != frames_sent)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d frames compared, %0d sent", env.model.frames_checked, frames_sent));
  endtask
endclass
