// Frames that do not refresh leave a stream to lapse

class corner_traffic_no_refresh extends dmp_corner_test;
  localparam int SUB = 660;
  localparam bit [31:0] TAL_MS = 32'd3;
  localparam int SPACING = 150;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    dmp_ied_frame stream = make_stream(90);
    dmp_ied_frame frame;
    ied_octets_t octets;
    longint unsigned lapse_ns;
    longint unsigned latest_ns;
    int kind;
    int sent;
    int alarms;

    // One microsecond per cycle, so the sweeper visits the stream about once a millisecond
    env.ptp.ps_per_cycle = 1_000_000;
    subscribe(stream, SUB, 32'd4);
    reader_enabled = 1'b1;
    frame = counters(stream, 32'd5, 32'd5, TAL_MS);
    frame.conf_rev = 32'd4;
    expect_verdict(0, frame.serialize(), REASON_INITIAL, "refresh");
    lapse_ns  = env.model.tod_at(last_job.tlast_cycle) + 64'(TAL_MS) * 64'd1_000_000;
    latest_ns = lapse_ns + 64'd512 + 64'(NUM_SUBS + 4) * 64'd1000;
    note($sformatf("stream lapses at %0d ns, alarm expected by %0d ns", lapse_ns, latest_ns));

    // Every kind of frame that must not refresh, until well past the lapse. Once the alarm flag
    // is set, a duplicate or stale frame would be INITIAL, so those are sent before the lapse only.
    while (env.ptp.tod_ns < latest_ns + 64'd200_000) begin
      frame = counters(stream, 32'd5, 32'd6, TAL_MS);
      frame.conf_rev = 32'd4;
      // Near and after the lapse, only frames that fail a check or do not parse
      if (kind % 8 < 3 && env.ptp.tod_ns + 64'd100_000 >= lapse_ns) kind = 3;
      case (
      kind++
      % 8)
        0: begin
          frame.sq_num = 32'd5;
          expect_verdict(sent % NUM_PORTS, frame.serialize(), REASON_DUPLICATE, "duplicate");
        end
        1: begin
          frame.st_num = 32'd4;
          expect_verdict(sent % NUM_PORTS, frame.serialize(), REASON_STALE, "older stNum");
        end
        2: begin
          frame.sq_num = 32'd4;
          expect_verdict(sent % NUM_PORTS, frame.serialize(), REASON_STALE, "older sqNum");
        end
        3: begin
          frame.conf_rev = 32'd5;
          expect_verdict(sent % NUM_PORTS, frame.serialize(), REASON_CONFREV, "confRev 5");
        end
        4: begin
          frame.has_simulation = 1'b1;
          frame.simulation = 1'b1;
          expect_verdict(sent % NUM_PORTS, frame.serialize(), REASON_SIMULATION, "simulation");
        end
        5: begin
          frame.has_ndscom = 1'b1;
          frame.ndscom = 1'b1;
          expect_verdict(sent % NUM_PORTS, frame.serialize(), REASON_NDSCOM, "ndsCom");
        end
        6: begin
          expect_verdict(sent % NUM_PORTS, frame.serialize(), REASON_MAC_ERROR, "MAC error", 1'b1);
        end
        default: begin
          octets = frame.serialize();
          while (octets.size() > 40) void'(octets.pop_back());
          expect_verdict(sent % NUM_PORTS, octets, REASON_TRUNCATED, "truncated", 1'b0, 1'b0);
        end
      endcase
      sent++;

      // No alarm before the lapse, one after it
      if (env.ptp.tod_ns + 64'd100_000 < lapse_ns) expect_flags(SUB, 3'b011, "before the lapse");
      env.wait_cycles(SPACING);
    end
    expect_flags(SUB, 3'b111, "after the lapse");
    note($sformatf("%0d frames that do not refresh sent", sent));

    // The ALARM record comes from the sweeper within one sweep of the lapse plus the grace
    quiesce(20);
    drain_queue();
    expect_records(SUB, RECORD_ALARM, SOURCE_SWEEPER, 1, "lapse under frames that do not refresh");
    expect_records(SUB, RECORD_CLEAR, SOURCE_FRAME, 0, "lapse under frames that do not refresh");
    foreach (records_read[i]) begin
      if (records_read[i].info[9:0] != 10'(SUB) || records_read[i].info[16] != RECORD_ALARM)
        continue;
      alarms++;
      if (records_read[i].timestamp < lapse_ns + 64'd512 || records_read[i].timestamp > latest_ns)
        error($sformatf(
              "ALARM at %0d ns, expected from %0d to %0d ns",
              records_read[i].timestamp,
              lapse_ns + 64'd512,
              latest_ns
              ));
    end
    if (alarms != 1) error($sformatf("%0d ALARM records read, expected 1", alarms));

    // The next retransmission restarts the stream with a CLEAR
    frame = counters(stream, 32'd5, 32'd6, TAL_MS);
    frame.conf_rev = 32'd4;
    expect_verdict(1, frame.serialize(), REASON_INITIAL, "retransmission after the lapse");
    quiesce(20);
    drain_queue();
    expect_records(SUB, RECORD_CLEAR, SOURCE_FRAME, 1, "retransmission after the lapse");
    expect_records(SUB, RECORD_ALARM, SOURCE_FRAME, 0, "retransmission after the lapse");
    expect_flags(SUB, 3'b011, "after the retransmission");
  endtask
endclass
