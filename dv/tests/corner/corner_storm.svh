// Alarm storm of every subscription with the host stalled

class corner_storm extends dmp_corner_test;
  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  function dmp_ied_frame storm_stream(int sub);
    dmp_ied_frame stream = new();
    stream.destination = 48'h010C_CD01_1000 + 48'(sub);
    stream.source = 48'h0250_C202_0000 + 48'(sub);
    stream.appid = 16'h4000 + 16'(sub);
    stream.vlan_tagged = sub % 3 != 0;
    stream.vid = stream.vlan_tagged ? 12'(1 + sub % 4000) : 12'd0;
    stream.gocb_ref = $sformatf("S%0d/LLN0$GO$g", sub);
    stream.dat_set = "S/LLN0$d";
    stream.num_entries = 1;
    return stream;
  endfunction

  task body();
    dmp_ied_frame streams[NUM_SUBS];
    dmp_ied_frame frame;
    bit [31:0] value;
    longint unsigned first_lapse;
    longint unsigned last_lapse;
    int sweeper_alarms;
    int frame_clears;

    // Every subscription
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      streams[sub] = storm_stream(sub);
      subscribe(streams[sub], sub, 32'd1);
      if (sub % 256 == 255) note($sformatf("%0d subscriptions programmed", sub + 1));
    end

    // One frame each with a TAL of 1 ms, as fast as the taps allow
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      frame = counters(streams[sub], 32'd1, 32'd1, 32'd1);
      send_frame(sub % NUM_PORTS, frame);
    end
    quiesce();
    first_lapse = 64'hFFFF_FFFF_FFFF_FFFF;
    last_lapse  = 0;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      if (env.model.states[sub].lapse_ns < first_lapse)
        first_lapse = env.model.states[sub].lapse_ns;
      if (env.model.states[sub].lapse_ns > last_lapse) last_lapse = env.model.states[sub].lapse_ns;
    end
    note($sformatf("1024 subscriptions armed, lapses spread over %0d ns", last_lapse - first_lapse
         ));

    // Run the clock 64 times fast until 20 us before the first lapse
    env.ptp.ps_per_cycle = 800_000;
    while (env.ptp.tod_ns + 64'd20_000 + 64'd1_000 < first_lapse) @(negedge vif.clk);
    env.ptp.ps_per_cycle = 12_500;
    note("time back at the nominal rate before the first lapse");

    // Every subscription lapses and the sweeper raises 1,024 ALARMs
    while (env.ptp.tod_ns < last_lapse + 64'd20_000) @(negedge vif.clk);
    env.wait_cycles(NUM_SUBS + 16);
    env.host.read(REG_QUEUE_LEVEL, value);
    if (value != NUM_SUBS)
      error($sformatf("QUEUE_LEVEL %0d after the storm, expected %0d", value, NUM_SUBS));
    note($sformatf("storm over, QUEUE_LEVEL %0d", value));

    // Every subscription recovers, filling the queue to 2,048 records exactly
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      frame = counters(streams[sub], 32'd1, 32'd2, 32'd60_000);
      send_frame((sub + 3) % NUM_PORTS, frame);
    end
    quiesce(16);
    env.host.read(REG_QUEUE_LEVEL, value);
    if (value != QUEUE_RECORDS)
      error($sformatf("QUEUE_LEVEL %0d after recovery, expected %0d", value, QUEUE_RECORDS));
    env.host.read(REG_QUEUE_DROP_COUNT, value);
    if (value != 0) error($sformatf("QUEUE_DROP_COUNT %0d, expected 0", value));

    // The host reads everything
    drain_queue();
    foreach (records_read[i]) begin
      if (records_read[i].info[16] == RECORD_ALARM && records_read[i].info[17] == SOURCE_SWEEPER)
        sweeper_alarms++;
      if (records_read[i].info[16] == RECORD_CLEAR && records_read[i].info[17] == SOURCE_FRAME)
        frame_clears++;
    end
    if (sweeper_alarms != NUM_SUBS || frame_clears != NUM_SUBS || records_read.size() != QUEUE_RECORDS)
      error($sformatf(
            "%0d records: %0d sweeper ALARMs and %0d frame CLEARs, expected 1024 each",
            records_read.size(),
            sweeper_alarms,
            frame_clears
            ));
    if (alarm_lateness_max_ns > 64'd15_000)
      error($sformatf(
            "an ALARM came %0d ns after its deadline, the limit is 15 us", alarm_lateness_max_ns));
    if (alarm_early != 0) error($sformatf("%0d ALARMs before their deadline", alarm_early));
    $display("MEASURE alarm_lateness_max_ns=%0d alarm_early=%0d records=%0d",
             alarm_lateness_max_ns, alarm_early, records_read.size());
  endtask
endclass
