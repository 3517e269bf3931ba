// Node frames decoded by tshark

class hsr_corner_pcap_tshark extends dmp_hsr_corner_test;
  typedef struct {
    dmp_hsr_tap_job  job;
    dmp_hsr_octets_t octets;
  } sent_t;

  sent_t from_interlink[$];
  bit prp_phase;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // Place, send and capture the copies of the nodes
  task send_all(ref dmp_hsr_copy copies[$]);
    plan.reset_ports(env.cycle() + 20);
    plan.place_all(copies);
    foreach (copies[i]) begin
      dmp_hsr_tap_job job = send_copy(copies[i]);
      capture(copies[i].frame.octets(), copies[i].start_cycle, copies[i].port,
              copies[i].frame.fcs_octets != 0, prp_phase, copies[i].describe());
      if (copies[i].port == PORT_I)
        from_interlink.push_back('{job: job, octets: copies[i].frame.octets()});
      while (copies[i].start_cycle > env.cycle() + 1500) env.wait_cycles(100);
    end
    copies.delete();
  endtask

  // The frames that the switch makes from the frames of I with the verdict's tag or trailer
  function void capture_edited(bit [2:0] net_id);
    foreach (from_interlink[i]) begin
      corner_end_seen_t seen;
      dmp_hsr_octets_t octets = from_interlink[i].octets;
      int v = (octets[12] == 8'h81 && octets[13] == 8'h00) ? 4 : 0;
      if (!end_of(PORT_I, from_interlink[i].job, seen) || seen.edit != EDIT_ADD) continue;
      for (int lan = 0; lan < 2; lan++) begin
        dmp_hsr_octets_t edited = octets;
        if (prp_phase) begin
          bit [3:0] lan_id = lan == 0 ? LAN_ID_A : LAN_ID_B;
          edited.push_back(seen.seq[15:8]);
          edited.push_back(seen.seq[7:0]);
          edited.push_back({lan_id, 4'(seen.lsdu_size >> 8)});
          edited.push_back(seen.lsdu_size[7:0]);
          edited.push_back(PRP_SUFFIX[15:8]);
          edited.push_back(PRP_SUFFIX[7:0]);
        end else begin
          edited.insert(12 + v, ETHERTYPE_HSR[15:8]);
          edited.insert(13 + v, ETHERTYPE_HSR[7:0]);
          edited.insert(14 + v, {net_id, lan[0], 4'(seen.lsdu_size >> 8)});
          edited.insert(15 + v, seen.lsdu_size[7:0]);
          edited.insert(16 + v, seen.seq[15:8]);
          edited.insert(17 + v, seen.seq[7:0]);
        end
        capture(edited, from_interlink[i].job.tlast_cycle + END_LATENCY, lan, 1'b0, prp_phase,
                "edited frame from I");
      end
    end
    from_interlink.delete();
  endfunction

  task body();
    dmp_hsr_ring_node rings[4];
    dmp_hsr_prp_node lans[4];
    dmp_hsr_interlink_node own;
    dmp_hsr_copy copies[$];
    longint now;
    int differences;

    if (!pcap.open()) error("the capture file cannot be opened");

    // HSR: IED bursts with and without VLAN, faults of the tag, own frames from I
    prp_phase = 1'b0;
    env.configure(1'b0, 1'b1, 1'b0, 1'b0, 3'd5);
    foreach (rings[i]) begin
      rings[i] = new($sformatf("ring%0d", i), node(110 + i));
      rings[i].net_id = 3'(i + 1);
      rings[i].vlan_tagged = i % 2 == 1;
      rings[i].next_seq = 16'(i * 16'h3FFF);
      rings[i].traffic = new(200, 4000);
      rings[i].traffic.event_percent = 10;
      rings[i].skew_min = -300;
      rings[i].skew_max = 300;
      rings[i].lose_percent = 5;
      rings[i].corrupt_percent = 5;
      rings[i].seq_error_percent = 5;
    end
    own = new("own", node(119));
    own.net_id = 3'd5;
    own.return_percent = 50;
    own.link_local_percent = 10;
    own.payload_min = 20;
    own.payload_max = 300;
    now = env.cycle() + 50;
    for (int i = 0; i < 160; i++) begin
      dmp_hsr_ring_node ring = rings[i%4];
      int first_index = copies.size();
      ring.emit(now, copies);

      // Bad sizes and cuts inside the tag on a few copies
      if (i % 17 == 5 && copies.size() > first_index) begin
        copies[first_index].frame = copies[first_index].frame.clone();
        copies[first_index].frame.lsdu_error = i % 2 == 0 ? 2 : -3;
      end
      if (i % 23 == 7 && copies.size() > first_index) begin
        copies[first_index].frame = copies[first_index].frame.clone();
        copies[first_index].frame.truncate_to = 15 + copies[first_index].frame.vlan_octets() + i % 3;
      end
      if (i % 3 == 0) own.emit(now, copies);
      now += ring.traffic.next_gap() / 8;
      if (copies.size() > 40) send_all(copies);
    end
    foreach (rings[i]) rings[i].flush(copies);
    send_all(copies);
    env.wait_verdicts();
    capture_edited(3'd5);
    foreach (rings[i]) progress(rings[i].summary());
    progress(own.summary());

    // PRP: IED frames, wrong LanId, missing and cut trailers, frames from I
    prp_phase = 1'b1;
    env.configure(1'b1, 1'b1);
    foreach (lans[i]) begin
      lans[i] = new($sformatf("lan%0d", i), node(120 + i));
      lans[i].vlan_tagged = i % 2 == 0;
      lans[i].traffic = new(200, 4000);
      lans[i].traffic.event_percent = 10;
      lans[i].skew_min = -300;
      lans[i].skew_max = 300;
      lans[i].lose_a_percent = 5;
      lans[i].wrong_lan_percent = 10;
      lans[i].missing_trailer_percent = 10;
      lans[i].corrupt_percent = 3;
      lans[i].silent_lan = i == 3 ? PORT_B : -1;
    end
    own.prp = 1'b1;
    own.goose = 1'b1;
    own.return_percent = 0;
    now = env.cycle() + 50;
    for (int i = 0; i < 160; i++) begin
      dmp_hsr_prp_node lan = lans[i%4];
      int first_index = copies.size();
      lan.emit(now, copies);
      if (i % 19 == 3 && copies.size() > first_index) begin
        copies[first_index].frame = copies[first_index].frame.clone();
        copies[first_index].frame.truncate_to = copies[first_index].frame.octets().size() - 1 - i % 6;
      end
      if (i % 13 == 4 && copies.size() > first_index) begin
        copies[first_index].frame = copies[first_index].frame.clone();
        copies[first_index].frame.lsdu_error = 1;
      end
      if (i % 3 == 0) own.emit(now, copies);
      now += lan.traffic.next_gap() / 8;
      if (copies.size() > 40) send_all(copies);
    end
    send_all(copies);
    env.wait_verdicts();
    capture_edited(3'd0);
    foreach (lans[i]) progress(lans[i].summary());
    progress(own.summary());

    // Decode with tshark and compare with the model
    env.read_counters();
    differences = tshark.run(pcap);
    if (differences != 0)
      error($sformatf("%0d differences between tshark and the model", differences));
    if (tshark.compared_hsr == 0 || tshark.compared_prp == 0)
      error("tshark compared no HSR or no PRP frame");
  endtask
endclass
