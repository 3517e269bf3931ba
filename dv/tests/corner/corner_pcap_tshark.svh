// Publishers decoded by tshark

class corner_pcap_tshark extends dmp_corner_test;
  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    dmp_ied_publisher publishers[$];
    dmp_ied_publisher publisher;
    dmp_ied_frame stream;
    bit [31:0] tal_values[5] = '{32'd100, 32'd1000, 32'd100_000, 32'd20_000_000, 32'hB2D0_5E00};
    bit [31:0] count_values[5] = '{
        32'd1,
        32'h0000_0100,
        32'h0001_2345,
        32'h0123_4567,
        32'hFFFF_FFF0
    };
    bit [31:0] rev_values[5] = '{32'd7, 32'h0000_1234, 32'h0012_3456, 32'h1234_5678, 32'h8765_4321};

    // One microsecond of time per cycle
    env.ptp.ps_per_cycle = 1_000_000;

    // Every optional-field combination, tagged and untagged, padded and not
    for (int i = 0; i < 20; i++) begin
      stream = new();
      stream.destination = 48'h010C_CD01_0000 | 48'(i);
      stream.source = 48'h0250_C200_0100 | 48'(i);
      stream.appid = 16'h1000 + 16'(i);
      stream.vlan_tagged = i[3];
      stream.vlan_priority = 3'(i % 8);
      stream.vid = i[3] ? 12'd100 + 12'(i) : 12'd0;
      stream.has_go_id = i[0];
      stream.has_simulation = i[1];
      stream.has_ndscom = i[2];
      stream.simulation = i >= 16 && i[1];
      stream.ndscom = 1'b0;
      if (i % 4 < 2) begin
        stream.gocb_ref = $sformatf("E%0d/LLN0$GO$g", i);
        stream.dat_set = "E/LLN0$d";
        stream.go_id = "g";
        stream.num_entries = 1;
      end
      stream.pad_to = (i % 3 == 0) ? 0 : 60;
      stream.fcs_octets = (i % 5 == 4) ? 4 : 0;
      stream.tal = tal_values[i%5];
      stream.conf_rev = rev_values[(i+3)%5];
      if (i == 5 || i == 13) begin
        stream.integer_width[TAG_CONF_REV] = 5;
        stream.integer_width[TAG_SQ_NUM]   = 4;
      end
      publisher = new($sformatf("ied%0d", i), i % NUM_PORTS, stream);
      publisher.first_interval_ns = 64'd1_000_000;
      publisher.heartbeat_ns = 64'd8_000_000;
      if (i == 19) begin
        publisher.corrupt_percent   = 30;
        publisher.duplicate_percent = 10;
      end
      publishers.push_back(publisher);
      subscribe(stream, 40 + i, stream.conf_rev, stream.simulation);
    end
    note($sformatf("%0d publishers subscribed", publishers.size()));

    // Start with counters of every integer width
    reader_enabled = 1'b1;
    foreach (publishers[i])
      publishers[i].start(env.ptp.tod_ns + 64'(i) * 64'd50_000, count_values[(i+1)%5],
                          count_values[(i+2)%5]);

    // Bursts, backoff and heartbeats over 40 ms
    for (int round = 0; round < 4; round++) begin
      run_publishers(publishers, 10_000);
      foreach (publishers[i]) if ((i + round) % 3 == 0) publishers[i].state_change(env.ptp.tod_ns);
      note($sformatf("round %0d: %0d frames sent", round, frames_sent));
    end
    quiesce();
    foreach (publishers[i]) note(publishers[i].summary());
  endtask
endclass
