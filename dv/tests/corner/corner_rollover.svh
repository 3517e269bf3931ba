// stNum and sqNum roll-over

class corner_rollover extends dmp_corner_test;
  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    dmp_ied_frame stream;
    dmp_ied_frame frame;
    dmp_ied_publisher publisher;
    dmp_ied_publisher publishers[$];
    int port;

    // stNum, sqNum and the reason worked out with the distance rule of the specification
    bit [31:0] st_nums[$] = '{
        32'hFFFF_FFFE,
        32'hFFFF_FFFE,
        32'hFFFF_FFFE,
        32'hFFFF_FFFE,
        32'hFFFF_FFFE,
        32'hFFFF_FFFE,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_0001,
        32'hFFFF_FFFF,
        32'h0000_0000,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h0000_0003,
        32'h8000_0003,
        32'h8000_0002,
        32'h0000_0002,
        32'h0000_0001,
        32'h0000_0003
    };
    bit [31:0] sq_nums[$] = '{
        32'hFFFF_FFFE,
        32'hFFFF_FFFF,
        32'h0000_0001,
        32'h0000_0001,
        32'hFFFF_FFFF,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_0000,
        32'h0000_0007,
        32'h0000_0009,
        32'h0000_0000,
        32'hFFFF_FFFF,
        32'h7FFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFE,
        32'h0000_0000,
        32'hFFFF_FFFF,
        32'h0000_0001,
        32'h8000_0000,
        32'hFFFF_FFFF,
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000
    };
    int reasons[$] = '{
        REASON_INITIAL,
        REASON_RETRANSMISSION,
        REASON_RETRANSMISSION,
        REASON_DUPLICATE,
        REASON_STALE,
        REASON_STALE,
        REASON_NEW_EVENT,
        REASON_RETRANSMISSION,
        REASON_NEW_EVENT,
        REASON_STALE,
        REASON_STALE,
        REASON_MISSED,
        REASON_STALE,
        REASON_RETRANSMISSION,
        REASON_STALE,
        REASON_RETRANSMISSION,
        REASON_RETRANSMISSION,
        REASON_STALE,
        REASON_RETRANSMISSION,
        REASON_RETRANSMISSION,
        REASON_RETRANSMISSION,
        REASON_DUPLICATE,
        REASON_RETRANSMISSION,
        REASON_STALE,
        REASON_MISSED,
        REASON_MISSED,
        REASON_STALE,
        REASON_NEW_EVENT
    };

    // One microsecond of time per cycle
    env.ptp.ps_per_cycle = 1_000_000;
    stream = make_stream(30, 1'b1);
    subscribe(stream, 130, 32'd1);
    reader_enabled = 1'b1;

    // Directed counters across the wrap and the half range
    foreach (st_nums[i]) begin
      frame = counters(stream, st_nums[i], sq_nums[i], 32'd60000);
      expect_verdict(port++ % NUM_PORTS, frame.serialize(), reasons[i], $sformatf(
                     "stNum 0x%08h sqNum 0x%08h", st_nums[i], sq_nums[i]));
      if (i % 7 == 6) state_read(130);
    end
    note($sformatf("%0d directed frames checked", st_nums.size()));

    // Publishers whose retransmissions and state changes wrap
    for (int i = 0; i < 4; i++) begin
      stream = make_stream(31 + i, i[0]);
      stream.tal = 32'd100;
      subscribe(stream, 131 + i, 32'd1);
      publisher = new($sformatf("wrap%0d", i), 2 * i + 1, stream);
      publisher.first_interval_ns = 64'd1_000_000;
      publisher.heartbeat_ns = 64'd4_000_000;
      publishers.push_back(publisher);
      publisher.start(env.ptp.tod_ns + 64'(i) * 64'd100_000, 32'hFFFF_FFFF - 32'(i / 2),
                      32'hFFFF_FFFC + 32'(i));
    end
    for (int round = 0; round < 3; round++) begin
      run_publishers(publishers, 12_000);
      foreach (publishers[i]) publishers[i].state_change(env.ptp.tod_ns);
      note($sformatf("round %0d: %0d frames sent", round, frames_sent));
    end
    run_publishers(publishers, 12_000);
    quiesce();
    foreach (publishers[i]) begin
      note(publishers[i].summary());
      if (seen(
              131 + i, REASON_STALE
          ) + seen(
              131 + i, REASON_MISSED
          ) + seen(
              131 + i, REASON_DUPLICATE
          ) != 0)
        error($sformatf("publisher %0d: a wrapped counter was not taken as ahead", i));
      if (seen(131 + i, REASON_NEW_EVENT) != 3)
        error($sformatf(
              "publisher %0d: %0d NEW_EVENT, expected 3", i, seen(131 + i, REASON_NEW_EVENT)));
    end
  endtask
endclass
