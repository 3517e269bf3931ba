// MAC errors, tkeep on every beat position, tvalid gaps and runts

class corner_traffic_mac_errors extends dmp_corner_test;
  int port;
  int idle_tuser;
  int idle_tlast;
  int idle_keep;
  bit watching[NUM_PORTS];
  int sent_by_port[NUM_PORTS];
  int overrun_by_port[NUM_PORTS];

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // Count idle cycles inside a frame that carry tuser, tlast or a bad tkeep
  task idle_monitor();
    forever begin
      @(negedge vif.clk);
      #1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!watching[p] || vif.tap_tvalid[p]) continue;
        if (vif.tap_tuser[p]) idle_tuser++;
        if (vif.tap_tlast[p]) idle_tlast++;
        if (vif.tap_tkeep[p] != 2'b11) idle_keep++;
      end
    end
  endtask

  // Send one frame with a MAC error, a tkeep value or gaps, and check its reason
  task expect_job(ied_octets_t octets, int expected, string text, int tuser_beat = -1,
                  int keep_beat = -1, bit [1:0] keep = 2'b11, int gap = 0);
    int p = port++ % NUM_PORTS;
    int count;
    int predicted;
    dmp_tap_job job = send(p, octets, 1'b0, expected < REASON_MAC_ERROR, text);
    job.tuser_beat = tuser_beat < 0 ? tuser_beat : (tuser_beat >= job.beats() ? job.beats() - 1 :
                                                                                 tuser_beat);
    job.bad_keep_beat = keep_beat >= job.beats() ? job.beats() - 1 : keep_beat;
    job.bad_keep = keep;
    if (gap > 0) for (int b = 1; b < job.beats(); b++) job.gaps_before[b] = gap;
    sent_by_port[p]++;
    while (!job.started) @(negedge vif.clk);
    watching[p] = gap > 0;
    while (!job.done) @(negedge vif.clk);
    watching[p] = 1'b0;
    port_last_tlast[p] = job.tlast_cycle;
    count = port_verdicts[p];
    env.wait_until(job.tlast_cycle + TLAST_TO_S0 + SLOT_PERIOD + S0_TO_S5 + 1);
    #1;
    predicted = model_reason(p, job.tlast_cycle);
    expectations_checked++;
    if (predicted != expected)
      error($sformatf(
            "%s: the model predicts %s, expected %s",
            text,
            reason_name(
                predicted
            ),
            reason_name(
                expected
            )
            ));
    env.wait_until(job.tlast_cycle + VERDICT_LATENCY + 2);
    if (port_verdicts[p] != count + 1)
      error($sformatf(
            "%s: %0d verdicts on port %0d, expected one", text, port_verdicts[p] - count, p));
    else if (last_reason[p] != expected)
      error($sformatf(
            "%s: verdict %s, expected %s", text, reason_name(last_reason[p]), reason_name(expected)
            ));
  endtask

  function ied_octets_t first_octets(ied_octets_t octets, int count);
    ied_octets_t result = octets;
    while (result.size() > count) void'(result.pop_back());
    return result;
  endfunction

  // Errors on a matched stream, each followed by the frame it spoiled
  task mac_errors();
    dmp_ied_frame stream = make_stream(70);
    dmp_ied_frame frame;
    ied_octets_t octets;
    int beats;
    int middle;
    int apdu_end;

    subscribe(stream, 640, 32'd1);
    expect_job(counters(stream, 32'd1, 32'd1, 32'd5000).serialize(), REASON_INITIAL, "clean frame");
    frame = counters(stream, 32'd1, 32'd2, 32'd5000);
    frame.pad_to = 200;
    octets = frame.serialize();
    beats = (octets.size() + 1) / 2;
    middle = beats / 2;
    apdu_end = frame.header_offset + {octets[frame.header_offset+2], octets[frame.header_offset+3]};
    if (apdu_end / 2 + 2 >= beats) error("the padded frame has no padding beat");

    // tuser on the first, a middle, the last and a padding beat
    expect_job(octets, REASON_MAC_ERROR, "tuser on the first beat", 0);
    expect_job(octets, REASON_MAC_ERROR, "tuser on a middle beat", middle);
    expect_job(octets, REASON_MAC_ERROR, "tuser on the last beat", beats - 1);
    expect_job(octets, REASON_MAC_ERROR, "tuser on a padding beat past the APDU", apdu_end / 2 + 1);

    // tkeep other than 2'b11 on a beat that is not the last, or other than 2'b11 and 2'b01 on it
    expect_job(octets, REASON_MAC_ERROR, "tkeep 2'b01 on the first beat", -1, 0, 2'b01);
    expect_job(octets, REASON_MAC_ERROR, "tkeep 2'b01 on a middle beat", -1, middle, 2'b01);
    expect_job(octets, REASON_MAC_ERROR, "tkeep 2'b00 on a middle beat", -1, middle, 2'b00);
    expect_job(octets, REASON_MAC_ERROR, "tkeep 2'b10 on a middle beat", -1, middle, 2'b10);
    expect_job(octets, REASON_MAC_ERROR, "tkeep 2'b01 on the beat before the last", -1, beats - 2,
               2'b01);
    expect_job(octets, REASON_MAC_ERROR, "tkeep 2'b00 on the last beat", -1, beats - 1, 2'b00);
    expect_job(octets, REASON_MAC_ERROR, "tkeep 2'b10 on the last beat", -1, beats - 1, 2'b10);
    note("MAC errors on a frame of the stream checked");

    // The same counters, now clean, so none of the errored frames changed the state
    expect_job(octets, REASON_RETRANSMISSION, "the spoiled frame sent clean");

    // A legal tkeep 2'b01 on the last beat of a frame with an odd octet count
    frame = counters(stream, 32'd1, 32'd3, 32'd5000);
    frame.pad_to = 0;
    octets = frame.serialize();
    frame.pad_to = octets.size() + 1 + octets.size() % 2;
    octets = frame.serialize();
    expect_job(octets, REASON_RETRANSMISSION, $sformatf(
               "%0d octets, tkeep 2'b01 on the last beat", octets.size()));

    // tkeep 2'b01 on the last beat of an even count drops the last padding octet
    frame = counters(stream, 32'd1, 32'd4, 32'd5000);
    frame.pad_to = 0;
    octets = frame.serialize();
    frame.pad_to = octets.size() + 2 - octets.size() % 2;
    octets = frame.serialize();
    expect_job(octets, REASON_RETRANSMISSION, $sformatf(
               "%0d octets sent as %0d with tkeep 2'b01", octets.size(), octets.size() - 1), -1,
               (octets.size() + 1) / 2 - 1, 2'b01);

    // Idle cycles between every beat carry random tuser, tlast and tkeep
    frame = counters(stream, 32'd1, 32'd5, 32'd5000);
    expect_job(frame.serialize(), REASON_RETRANSMISSION, "three idle cycles before every beat", -1,
               -1, 2'b11, 3);
    frame = counters(stream, 32'd1, 32'd5, 32'd5000);
    expect_job(frame.serialize(), REASON_MAC_ERROR, "gaps and tuser on the last beat", 1000, -1,
               2'b11, 1);
    if (idle_tuser == 0 || idle_tlast == 0 || idle_keep == 0)
      error($sformatf(
            "idle cycles inside frames: %0d with tuser, %0d with tlast, %0d with a bad tkeep",
            idle_tuser,
            idle_tlast,
            idle_keep
            ));
    note($sformatf(
         "idle cycles inside frames: %0d with tuser, %0d with tlast, %0d with a bad tkeep",
         idle_tuser,
         idle_tlast,
         idle_keep
         ));

    // MAC_ERROR wins over every other reason
    frame = counters(stream, 32'd1, 32'd6, 32'd5000);
    frame.ether_type = 16'h0800;
    expect_job(frame.serialize(), REASON_MAC_ERROR, "non-GOOSE frame with tuser", 3);
    frame = counters(stream, 32'd1, 32'd6, 32'd5000);
    frame.appid = 16'h7777;
    expect_job(frame.serialize(), REASON_MAC_ERROR, "unmatched frame with tuser", 5);
    frame = counters(stream, 32'd1, 32'd6, 32'd5000);
    frame.conf_rev = 32'd9;
    expect_job(frame.serialize(), REASON_MAC_ERROR, "confRev mismatch with tuser", 12);
    frame = counters(stream, 32'd1, 32'd6, 32'd5000);
    frame.pdu_length_delta = 1;
    expect_job(frame.serialize(), REASON_MAC_ERROR, "bad goosePdu length with tuser", 0);
    octets = first_octets(counters(stream, 32'd1, 32'd6, 32'd5000).serialize(), 31);
    expect_job(octets, REASON_MAC_ERROR, "truncated frame with tuser on the last beat", 15);
    expect_job(octets, REASON_MAC_ERROR, "truncated frame with tkeep 2'b00 on the last beat", -1,
               15, 2'b00);
    expect_job(counters(stream, 32'd1, 32'd6, 32'd5000).serialize(), REASON_RETRANSMISSION,
               "clean frame after them");
    note("MAC_ERROR checked against the other reasons");
  endtask

  // Frames of 1 to 21 octets
  task runts();
    dmp_ied_frame tagged_stream = make_stream(71, 1'b1);
    ied_octets_t  whole = counters(tagged_stream, 32'd1, 32'd1, 32'd5000).serialize();
    for (int length = 1; length <= 21; length++)
      expect_job(first_octets(whole, length), REASON_TRUNCATED, $sformatf(
                 "tagged GOOSE runt of %0d octets", length));
    expect_job(first_octets(whole, 1), REASON_MAC_ERROR, "one octet with tuser", 0);
    expect_job(first_octets(whole, 1), REASON_MAC_ERROR, "one octet with tkeep 2'b00", -1, 0,
               2'b00);
    expect_job(first_octets(whole, 1), REASON_MAC_ERROR, "one octet with tkeep 2'b10", -1, 0,
               2'b10);
    expect_job(first_octets(whole, 2), REASON_TRUNCATED, "two octets in one beat");
    note("runts checked");
  endtask

  // One-beat frames on every port at the tap-rule limit, then one cycle inside it
  task runts_at_limit();
    ied_octets_t octets = '{8'h01};
    longint start;
    dmp_tap_job job;
    bit [31:0] data;
    int verdicts_before[NUM_PORTS];

    quiesce(20);
    foreach (verdicts_before[p]) verdicts_before[p] = port_verdicts[p];
    start = vif.cycle + 20;
    for (int i = 0; i < 40; i++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        void'(send_at(p, octets, start + TAP_RULE_CYCLES * i + (p % 3), 1'b0, "one-octet runt"));
        sent_by_port[p]++;
      end
    end
    quiesce();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_verdicts[p] - verdicts_before[p] != 40)
        error($sformatf(
              "port %0d: %0d verdicts for 40 runts 9 cycles apart",
              p,
              port_verdicts[p] - verdicts_before[p]
              ));
      if (last_reason[p] != REASON_TRUNCATED)
        error($sformatf("port %0d: last runt %s", p, reason_name(last_reason[p])));
      verdicts_before[p] = port_verdicts[p];
    end
    note("runts 9 cycles apart checked on every port");

    // Eight cycles apart, so every second one breaks the tap rule
    start = vif.cycle + 20;
    for (int i = 0; i < 20; i++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        job = new(octets);
        job.start_cycle = start + (TAP_RULE_CYCLES - 1) * i + p;
        env.taps[p].queue_job(job);
        sent_by_port[p]++;
        if (i % 2 == 1) overrun_by_port[p]++;
      end
    end
    quiesce(30);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_verdicts[p] - verdicts_before[p] != 10)
        error($sformatf(
              "port %0d: %0d verdicts for 20 runts 8 cycles apart, expected 10",
              p,
              port_verdicts[p] - verdicts_before[p]
              ));
      read_register(REG_PORT_OVERRUN_COUNT + 12'(4 * p), data);
      if (data != 32'(overrun_by_port[p]))
        error($sformatf(
              "port %0d: PORT_OVERRUN_COUNT %0d, expected %0d", p, data, overrun_by_port[p]));
      read_register(REG_PORT_VERDICT_COUNT + 12'(4 * p), data);
      if (data != 32'(sent_by_port[p] - overrun_by_port[p]))
        error($sformatf(
              "port %0d: PORT_VERDICT_COUNT %0d, expected %0d",
              p,
              data,
              sent_by_port[p] - overrun_by_port[p]
              ));
    end
    note("runts 8 cycles apart checked on every port");
  endtask

  task body();
    fork
      idle_monitor();
    join_none
    reader_enabled = 1'b1;
    mac_errors();
    runts();
    runts_at_limit();
    quiesce();
  endtask
endclass
