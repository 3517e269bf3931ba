// Every messageType and versionPTP, nonzero transportSpecific, and tag orders the walk rejects

class tc_top_message_types extends dmp_tc_top_test;
  int expected_corrected;
  int expected_rx_records;
  int expected_tx_records;
  int frames_sent;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // A PTP message with the octets a real node may put around messageType and versionPTP
  function dmp_tc_frame varied(bit [3:0] message_type, int tags, bit [3:0] version = PTP_VERSION);
    dmp_tc_frame frame = message(message_type, sequence_of(0, message_type), 8'd0, tags);
    frame.transport_specific = 4'($urandom_range(1, 15));
    frame.minor_version = 4'($urandom);
    frame.version = version;

    // A management message needs its hop counts, action and one TLV for tshark to decode it
    if (message_type == MSG_MANAGEMENT) frame.requesting_port = 80'h0101_0000_0001_0002_0000;
    return frame;
  endfunction

  // Octets with a 4-octet tag put in at an offset, and the FCS made again
  function dmp_tc_octets_t insert_tag(dmp_tc_frame frame, int offset, bit [15:0] tpid);
    dmp_tc_octets_t octets;
    frame.fcs = 1'b0;
    octets = frame.octets();
    octets.insert(offset, 8'h05);
    octets.insert(offset, 8'h00);
    octets.insert(offset, tpid[7:0]);
    octets.insert(offset, tpid[15:8]);
    return append_fcs(octets);
  endfunction

  // Into a tap and on to another port; event counts as the Frame walk and Correction give them
  task through_switch(int p, dmp_tc_octets_t octets, bit is_event, string kind);
    void'(env.send(p, octets, only(other_port(p)), kind));
    frames_sent++;
    if (is_event) begin
      expected_corrected++;
      expected_rx_records++;
    end
  endtask

  task from_host(int p, dmp_tc_octets_t octets, bit is_ptp, bit is_event, string kind);
    void'(env.send_host(
        p, octets, 1'b1, 1'b1, env.host_time(), env.model.epoch, 1'b1, -1.0, 0, kind
    ));
    frames_sent++;
    if (is_event) expected_corrected++;
    if (is_ptp) expected_tx_records++;
  endtask

  task body();
    int rx_records = 0;
    int tx_records = 0;
    bit [3:0] versions[] = '{4'h0, 4'h1, 4'h3, 4'hA, 4'hF};
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);

    progress("every messageType with every tag layout, through the switch and from the host");
    for (int t = 0; t < 16; t++)
      for (int tags = 0; tags < 4; tags++) begin
        int p = (t + tags) % NUM_PORTS;
        through_switch(p, varied(4'(t), tags).octets(), t <= 3, $sformatf("messageType %0d", t));
        from_host(p, varied(4'(t), tags).octets(), 1'b1, t <= 3, $sformatf("host messageType %0d", t
                  ));
        env.wait_cycles(60);
      end
    env.drain();

    progress("versionPTP other than 2 in the low nibble");
    foreach (versions[i]) begin
      for (int t = 0; t < 4; t++) begin
        through_switch(t, varied(4'(t), i % 4, versions[i]).octets(), 1'b0, "other version");
        from_host(t + 4, varied(4'(t), i % 4, versions[i]).octets(), 1'b0, 1'b0,
                  "host other version");
      end
      env.wait_cycles(200);
    end
    env.drain();

    // Only 802.1Q and then HSR are skipped, in that order
    progress("tags in an order or of a kind the walk does not skip");
    for (int t = 0; t < 4; t++) begin
      through_switch(t, insert_tag(varied(4'(t), 1), 16, TPID_VLAN), 1'b0, "two 802.1Q tags");
      through_switch(t + 4, insert_tag(varied(4'(t), 2), 18, TPID_VLAN), 1'b0,
                     "HSR tag, then 802.1Q");
      through_switch(t, insert_tag(varied(4'(t), 0), 12, 16'h88A8), 1'b0, "802.1ad S-tag");
      from_host(t + 4, insert_tag(varied(4'(t), 0), 12, 16'h88A8), 1'b0, 1'b0,
                "host 802.1ad S-tag");
      through_switch(t, insert_tag(udp_event(16'(t)), 12, TPID_VLAN), 1'b0,
                     "Sync over UDP with 802.1Q");
      env.wait_cycles(300);
    end
    env.drain();

    // The stamp class needs the whole 34-octet header, FCS included when the stream has one
    progress("headers cut at 33 and 34 octets on the stream");
    for (int tags = 0; tags < 4; tags++) begin
      int header = 14 + (tags[0] ? 4 : 0) + (tags[1] ? 6 : 0);
      for (int cut = 33; cut <= 34; cut++) begin
        dmp_tc_frame frame = varied(MSG_PDELAY_REQ, tags);
        frame.min_length = 0;
        frame.truncate   = header + cut - FCS_OCTETS;
        void'(env.send(tags * 2 + cut - 33, frame.octets(), '0, "cut header"));
        frames_sent++;
        if (cut == 34) expected_rx_records++;
      end
    end
    env.drain();

    wrap_up();
    foreach (env.records[i])
      if (env.records[i].direction == DIRECTION_TX) tx_records++;
      else rx_records++;
    measure($sformatf(
            "tc_message_types_frames=%0d corrected=%0d rx_records=%0d tx_records=%0d stamps=%0d",
            env.model.frames_checked,
            env.model.frames_corrected,
            rx_records,
            tx_records,
            env.model.stamps_checked
            ));
    if (env.model.frames_corrected != expected_corrected)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d frames corrected, %0d event messages sent",
                           env.model.frames_corrected,
                           expected_corrected
                           ));
    if (rx_records != expected_rx_records || tx_records != expected_tx_records)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%0d receive and %0d transmit records read, expected %0d and %0d",
                           rx_records,
                           tx_records,
                           expected_rx_records,
                           expected_tx_records
                           ));
  endtask
endclass
