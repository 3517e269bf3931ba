// IED publishers with faults

class corner_publishers extends dmp_corner_test;
  localparam int FIRST_SUB = 300;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    dmp_ied_publisher publishers[$];
    dmp_ied_publisher publisher;
    dmp_ied_frame stream;
    longint unsigned start_ns;
    int malformed;
    int predicted_malformed;
    string names[12] = '{
        "clean",
        "lossy",
        "duplicating",
        "reordering",
        "corrupting",
        "silent",
        "restarting",
        "mixed",
        "tagged",
        "fast",
        "slow",
        "busy"
    };

    // One microsecond of time per cycle
    env.ptp.ps_per_cycle = 1_000_000;

    // Twelve IEDs on eight ports, TAL twice the next interval
    foreach (names[i]) begin
      stream = make_stream(150 + i, i >= 7);
      stream.has_go_id = i % 2 == 0;
      stream.has_simulation = i % 3 == 0;
      stream.has_ndscom = i % 4 == 0;
      stream.num_entries = 2 + i;
      publisher = new(names[i], i % NUM_PORTS, stream);
      publisher.first_interval_ns = 64'd2_000_000;
      publisher.heartbeat_ns = (i == 9) ? 64'd8_000_000 : (i == 10) ? 64'd40_000_000 :
          64'd16_000_000;
      publisher.tal_factor = 2;
      publishers.push_back(publisher);
      subscribe(stream, FIRST_SUB + i, 32'd1);
    end
    publishers[1].loss_percent = 15;
    publishers[2].duplicate_percent = 15;
    publishers[3].reorder_percent = 25;
    publishers[4].corrupt_percent = 15;
    publishers[7].loss_percent = 5;
    publishers[7].duplicate_percent = 5;
    publishers[7].reorder_percent = 5;
    publishers[7].corrupt_percent = 5;
    publishers[11].first_interval_ns = 64'd1_000_000;
    reader_enabled = 1'b1;

    // Start, with the silent window from 80 ms to 160 ms
    start_ns = env.ptp.tod_ns;
    foreach (publishers[i]) publishers[i].start(start_ns + 64'(i) * 64'd300_000);
    publishers[5].go_silent(start_ns + 64'd80_000_000, start_ns + 64'd160_000_000);
    note($sformatf("%0d publishers started", publishers.size()));

    // 300 ms in steps of 20 ms, with state changes and one restart
    for (int step = 0; step < 15; step++) begin
      run_publishers(publishers, 20_000);
      // Keep the restarting IED two events ahead, so its restart falls behind
      foreach (publishers[i])
      if ($urandom_range(0, 2) == 0 || i == 11 || (i == 6 && (step == 5 || step == 6)))
        publishers[i].state_change(env.ptp.tod_ns);
      if (step == 7) publishers[6].restart(env.ptp.tod_ns);
      note($sformatf(
           "%0d ms: %0d frames, %0d records raised",
           (step + 1) * 20,
           frames_sent,
           env.model.records.size()
           ));
    end
    foreach (publishers[i]) publishers[i].stop();
    flush_publishers(publishers);
    quiesce();
    drain_queue();
    foreach (publishers[i]) note(publishers[i].summary());

    // Outcomes each fault must have produced
    for (int r = REASON_MAC_ERROR; r < NUM_REASONS; r++) begin
      malformed += verdicts_by_reason[r];
      predicted_malformed += predicted_by_reason[r];
    end
    if (malformed == 0 || predicted_malformed == 0)
      error($sformatf(
            "corrupted frames: %0d malformed verdicts, %0d in the model",
            malformed,
            predicted_malformed
            ));
    expect_seen(FIRST_SUB + 2, REASON_DUPLICATE, 1, 1000, "duplicating IED");
    expect_seen(FIRST_SUB + 3, REASON_STALE, 1, 1000, "reordering IED");
    expect_seen(FIRST_SUB + 5, REASON_INITIAL, 2, 1000, "silent IED");
    expect_lapse(FIRST_SUB + 5, "silent IED");
    expect_seen(FIRST_SUB + 6, REASON_STALE, 1, 1000, "restarted IED");
    expect_seen(FIRST_SUB + 6, REASON_INITIAL, 2, 1000, "restarted IED");
    expect_lapse(FIRST_SUB + 6, "restarted IED");
    expect_seen(FIRST_SUB, REASON_INITIAL, 1, 1, "clean IED");
    expect_seen(FIRST_SUB, REASON_STALE, 0, 0, "clean IED");
    if (records_for(FIRST_SUB) != 0) error("the clean IED raised records");
  endtask

  // A lapse gives a sweeper ALARM and a frame CLEAR
  function void expect_lapse(int sub, string text);
    int alarms = model_records_of(sub, RECORD_ALARM, SOURCE_SWEEPER);
    int clears = model_records_of(sub, RECORD_CLEAR, SOURCE_FRAME);
    if (alarms == 0 || clears == 0)
      error($sformatf("%s: the model raised %0d sweeper ALARMs and %0d CLEARs", text, alarms, clears
            ));
    if (records_of(
            sub, RECORD_ALARM, SOURCE_SWEEPER
        ) == 0 || records_of(
            sub, RECORD_CLEAR, SOURCE_FRAME
        ) == 0)
      error($sformatf(
            "%s: %0d sweeper ALARMs and %0d CLEARs read",
            text,
            records_of(
                sub, RECORD_ALARM, SOURCE_SWEEPER
            ),
            records_of(
                sub, RECORD_CLEAR, SOURCE_FRAME
            )
            ));
  endfunction
endclass
