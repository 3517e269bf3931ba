// Record timestamps to the cycle

class corner_timestamps extends dmp_corner_test;
  localparam int STREAMS = 96;
  localparam int FIRST_SUB = 200;
  dmp_ied_frame streams[STREAMS];
  bit [31:0] st_nums[STREAMS];
  bit [31:0] sq_nums[STREAMS];
  longint triple_cycles[$];

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  function dmp_ied_frame next_frame(int i, bit [31:0] tal);
    int pick = $urandom_range(0, 19);
    if (pick == 0) begin
      st_nums[i] = dmp_ied_publisher::next_count(st_nums[i]);
      sq_nums[i] = 0;
    end else if (pick > 2) sq_nums[i] = dmp_ied_publisher::next_count(sq_nums[i]);
    return counters(streams[i], st_nums[i], sq_nums[i], tal);
  endfunction

  // A frame that always refreshes: the next sqNum of the stream
  function dmp_ied_frame advance(int i, bit [31:0] tal);
    sq_nums[i] = dmp_ied_publisher::next_count(sq_nums[i]);
    return counters(streams[i], st_nums[i], sq_nums[i], tal);
  endfunction

  // Random traffic with TAL values that lapse within the run
  task traffic(int frames);
    int i;
    bit [31:0] tal;
    for (int n = 0; n < frames; n++) begin
      i   = $urandom_range(0, STREAMS - 1);
      tal = (i % 3 == 2) ? 32'd1 : 32'd0;
      send_frame($urandom_range(0, NUM_PORTS - 1), next_frame(i, tal));
      repeat ($urandom_range(0, 8)) @(negedge vif.clk);
    end
    quiesce();
  endtask

  // A sweeper ALARM, a frame ALARM and a frame CLEAR in one cycle
  task triple(int x, int y);
    longint c;
    longint now;
    int port;
    dmp_tap_job job;
    quiesce();
    now = vif.cycle;
    c   = sweep_after(FIRST_SUB + x, now + 1200);
    while (slot_of(c - S0_TO_S5) == HOST_SLOT) c += NUM_SUBS;
    port = slot_of(c - S0_TO_S5);

    // Refresh both streams with TAL 0 after their last sweeper visits
    env.wait_until(c - 700);
    send_frame((port + 1) % NUM_PORTS, advance(x, 32'd0));
    send_frame((port + 2) % NUM_PORTS, advance(y, 32'd0));

    // The late frame of y reaches S5 in the cycle the sweeper raises x
    job = send_at(port, advance(y, 32'd0).serialize(), c - S0_TO_S5 - TLAST_TO_S0);
    check_tlast(job, c - S0_TO_S5 - TLAST_TO_S0);
    env.wait_until(c + 1);
    triple_cycles.push_back(c);
  endtask

  // The three records of each triple were raised and read together and in order
  function void check_triples();
    foreach (triple_cycles[t]) begin
      int found = -1;
      int raised[$];
      foreach (env.model.records[i])
      if (env.model.records[i].raised == triple_cycles[t]) raised.push_back(i);
      if (raised.size() != 3 || env.model.records[raised[0]].source != SOURCE_SWEEPER ||
          env.model.records[raised[1]].kind != RECORD_ALARM ||
          env.model.records[raised[2]].kind != RECORD_CLEAR)
        error($sformatf(
              "the model raised %0d records in cycle %0d, expected a triple",
              raised.size(),
              triple_cycles[t]
              ));
      foreach (records_read[i]) begin
        if (i + 2 >= records_read.size()) break;
        if (records_read[i].expected.raised == triple_cycles[t]) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        error($sformatf("no record raised in cycle %0d was read", triple_cycles[t]));
        continue;
      end
      if (records_read[found].info[17:16] != 2'b00 || records_read[found+1].info[17:16] != 2'b10 ||
          records_read[found+2].info[17:16] != 2'b11 ||
          records_read[found].timestamp != records_read[found+2].timestamp ||
          records_read[found+1].timestamp != records_read[found+2].timestamp)
        error($sformatf(
              "records of cycle %0d: source and type %02b %02b %02b, expected sweeper ALARM, frame ALARM, frame CLEAR at one timestamp",
              triple_cycles[t],
              records_read[found].info[17:16],
              records_read[found+1].info[17:16],
              records_read[found+2].info[17:16]
              ));
    end
  endfunction

  task body();
    for (int i = 0; i < STREAMS; i++) begin
      streams[i] = make_stream(100 + i, i % 4 == 1);
      streams[i].gocb_ref = $sformatf("T%0d/LLN0$GO$g", i);
      streams[i].dat_set = "T/LLN0$d";
      streams[i].num_entries = 2;
      st_nums[i] = 32'd1;
      subscribe(streams[i], FIRST_SUB + i, 32'd1);
    end
    reader_enabled  = 1'b1;
    reader_interval = 4;
    note($sformatf("%0d streams subscribed", STREAMS));

    for (int round = 0; round < 4; round++) begin
      traffic(1500);
      triple(round * 2, round * 2 + 5);
      triple(round * 2 + 40, round * 2 + 45);
      note($sformatf(
           "round %0d: %0d frames, %0d records raised, %0d read",
           round,
           frames_sent,
           env.model.records.size(),
           records_read.size()
           ));
    end
    traffic(500);
    env.wait_cycles(NUM_SUBS + 64);
    drain_queue();
    check_triples();
    if (record_mismatches != 0 || record_decreases != 0)
      error(
          $sformatf(
          "%0d timestamps differ from the model, %0d decrease", record_mismatches, record_decreases
          ));
    $display("MEASURE record_timestamp_mismatches=%0d records=%0d", record_mismatches,
             records_read.size());
  endtask
endclass
