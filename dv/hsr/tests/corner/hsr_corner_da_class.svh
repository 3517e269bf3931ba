// DA classes bit by bit, tags the engine must not see through, and PRP trailer limits

class hsr_corner_da_class extends dmp_hsr_corner_test;
  localparam bit [47:0] LINK_LOCAL_BASE = 48'h0180_C200_0000;

  int next_seq;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // Frame with a PRP trailer of a given LSDU size as its last n octets, FCS added when set
  function dmp_hsr_model_octets_t trailer_frame(bit [47:0] source, bit [15:0] seq, int n, bit vlan,
                                                int lsdu_size, bit [3:0] lan_id = LAN_ID_A);
    dmp_hsr_model_octets_t octets;
    bit [47:0] destination = 48'h010C_CD01_0001;
    for (int i = 0; i < 6; i++) octets.push_back(destination[47-8*i-:8]);
    for (int i = 0; i < 6; i++) octets.push_back(source[47-8*i-:8]);
    if (vlan) begin
      octets.push_back(8'h81);
      octets.push_back(8'h00);
      octets.push_back(8'h00);
      octets.push_back(8'h05);
    end
    while (octets.size() < 12 + (vlan ? 4 : 0) + 2)
    octets.push_back(octets.size() % 2 ? 8'hB5 : 8'h88);
    while (octets.size() < n - 6) octets.push_back(8'($urandom));
    while (octets.size() > n - 6) void'(octets.pop_back());
    octets.push_back(seq[15:8]);
    octets.push_back(seq[7:0]);
    octets.push_back({lan_id, 4'(lsdu_size >> 8)});
    octets.push_back(8'(lsdu_size));
    octets.push_back(8'h88);
    octets.push_back(8'hFB);
    if (fcs) repeat (FCS_OCTETS) octets.push_back(8'($urandom));
    return octets;
  endfunction

  // Walk one bit through the link-local DA on every tap
  task walk_da(bit prp_mode);
    dmp_hsr_tap_job jobs[3][$];
    bit local_da[$];
    env.configure(prp_mode);
    for (int i = -1; i < 48; i++) begin
      bit [47:0] destination = i < 0 ? LINK_LOCAL_BASE : LINK_LOCAL_BASE ^ (48'd1 << i);
      local_da.push_back(i < 4);
      for (int p = 0; p < NUM_TAPS; p++)
      jobs[p].push_back(env.send(p, plain(node(150 + p), 64, destination)));
    end
    env.wait_verdicts();
    foreach (local_da[k]) begin
      string what = $sformatf(
          "%s DA %s",
          prp_mode ? "PRP" : "HSR",
          k == 0 ? "01-80-C2-00-00-00" : $sformatf(
              "bit %0d flipped", k - 1
          )
      );
      corner_end_seen_t seen;
      for (int p = 0; p < NUM_RING; p++)
      expect_end({what, p == PORT_A ? " on A" : " on B"}, p, jobs[p][k],
                 local_da[k] || prp_mode ? 3'b100 : 3'b000,
                 local_da[k] ? REASON_LINK_LOCAL : prp_mode ? REASON_NO_TRAILER : REASON_UNTAGGED);
      hand_checks++;
      if (!end_of(PORT_I, jobs[PORT_I][k], seen)) hand_fail({what, " on I: no end verdict"});
      else if (seen.dest != 3'b011 || seen.reason != (local_da[k] ? REASON_LINK_LOCAL :
                                                       REASON_ACCEPT) ||
               seen.edit != (local_da[k] ? EDIT_NONE : EDIT_ADD))
        hand_fail($sformatf(
                  "%s on I: dest %03b edit %0d %s, expected dest 011 edit %0d %s",
                  what,
                  seen.dest,
                  seen.edit,
                  seen.reason.name(),
                  local_da[k] ? 0 : 2,
                  local_da[k] ? "LINK_LOCAL" : "ACCEPT"
                  ));
    end
    progress($sformatf(
             "%s: link-local DAs with each of the 48 bits flipped", prp_mode ? "PRP" : "HSR"));
  endtask

  // Supervision DAs and tags that the engine does not look through
  task tags_hidden();
    dmp_hsr_model_octets_t octets;
    dmp_hsr_tap_job job;
    env.configure(1'b0);

    octets = plain(node(160), 64, 48'h0115_4E00_0100);
    job = env.send(PORT_A, octets);
    env.wait_verdicts();
    expect_end("untagged supervision DA", PORT_A, job, 3'b000, REASON_UNTAGGED);

    begin
      dmp_hsr_frame supervision = frame(ENCAP_HSR, node(161), 16'h2001);
      supervision.destination = 48'h0115_4E00_01FF;
      job = env.send(PORT_A, supervision.octets());
      env.wait_verdicts();
      expect_head("HSR-tagged supervision DA", PORT_A, job, 1'b1, REASON_ACCEPT);
      expect_end("HSR-tagged supervision DA", PORT_A, job, 3'b100, REASON_ACCEPT);
    end

    // Two 802.1Q tags in front of the HSR tag
    begin
      dmp_hsr_frame inner = frame(ENCAP_HSR, node(162), 16'h2002, 68);
      inner.vlan_tagged = 1'b1;
      inner.vid = 12'd7;
      octets = inner.octets();
      octets.insert(12, 8'h81);
      octets.insert(13, 8'h00);
      octets.insert(14, 8'h00);
      octets.insert(15, 8'h09);
      job = env.send(PORT_A, octets);
      env.wait_verdicts();
      expect_no_head("two 802.1Q tags", PORT_A, job);
      expect_end("two 802.1Q tags", PORT_A, job, 3'b000, REASON_UNTAGGED);
    end

    // An 802.1ad S-tag in front of the HSR tag
    begin
      dmp_hsr_frame inner = frame(ENCAP_HSR, node(163), 16'h2003, 68);
      inner.vlan_tagged = 1'b1;
      octets = inner.octets();
      octets[12] = 8'h88;
      octets[13] = 8'hA8;
      job = env.send(PORT_B, octets);
      env.wait_verdicts();
      expect_no_head("802.1ad S-tag", PORT_B, job);
      expect_end("802.1ad S-tag", PORT_B, job, 3'b000, REASON_UNTAGGED);
    end
    progress("supervision DAs, two 802.1Q tags and an S-tag checked");
  endtask

  // PRP trailers at the shortest frame that can hold one, with and without VLAN
  task trailer_limits(bit with_fcs);
    typedef struct {
      int n;
      bit vlan;
      int lsdu_size;
      bit good;
    } limit_t;
    limit_t limits[] = '{
        '{20, 1'b0, 6, 1'b1},
        '{19, 1'b0, 5, 1'b0},
        '{21, 1'b0, 7, 1'b1},
        '{24, 1'b1, 6, 1'b1},
        '{23, 1'b1, 5, 1'b0},
        '{20, 1'b1, 2, 1'b0},
        '{22, 1'b1, 4, 1'b0},
        '{20, 1'b0, 2, 1'b0}
    };
    fcs = with_fcs;
    env.configure(1'b1, 1'b1, with_fcs);
    foreach (limits[i]) begin
      dmp_hsr_tap_job job;
      string what = $sformatf(
          "PRP frame of %0d octets%s%s with LSDU size %0d",
          limits[i].n,
          limits[i].vlan ? string'(", VLAN") : string'(""),
          with_fcs ? string'(", FCS") : string'(""),
          limits[i].lsdu_size
      );
      job = env.send(
          PORT_A,
          trailer_frame(
              node(170), 16'(next_seq++), limits[i].n, limits[i].vlan, limits[i].lsdu_size)
      );
      env.wait_verdicts();
      expect_end(what, PORT_A, job, 3'b100, limits[i].good ? REASON_ACCEPT : REASON_NO_TRAILER);
    end
    fcs = 1'b0;
    progress(
        $sformatf(
        "PRP trailer limits checked%s", with_fcs ? string'(" with the FCS on the tap") : string'("")
        ));
  endtask

  // Good trailers with every kind of LanId
  task lan_ids();
    bit [3:0] on_a[] = '{4'h0, 4'h5, 4'hF, 4'hB, 4'hA};
    bit [3:0] on_b[] = '{4'hA, 4'h3, 4'hB};
    bit [31:0] wrong_a;
    bit [31:0] wrong_b;
    env.configure(1'b1);
    read_counter(CNT_ERR_WRONG_LAN_A, wrong_a);
    read_counter(CNT_ERR_WRONG_LAN_B, wrong_b);
    foreach (on_a[i]) begin
      dmp_hsr_tap_job job = env.send(PORT_A, prp(node(180), 16'(next_seq++), on_a[i], 70));
      env.wait_verdicts();
      expect_end($sformatf("LanId %h on A", on_a[i]), PORT_A, job, 3'b100, REASON_ACCEPT);
    end
    foreach (on_b[i]) begin
      dmp_hsr_tap_job job = env.send(PORT_B, prp(node(181), 16'(next_seq++), on_b[i], 70));
      env.wait_verdicts();
      expect_end($sformatf("LanId %h on B", on_b[i]), PORT_B, job, 3'b100, REASON_ACCEPT);
    end
    env.wait_cycles(EVENT_MARGIN + 4);
    expect_counter(CNT_ERR_WRONG_LAN_A, wrong_a + 4);
    expect_counter(CNT_ERR_WRONG_LAN_B, wrong_b + 2);
    progress("LanIds other than A and B counted as wrong");
  endtask

  // In PRP an HSR tag from I is only payload, and a MAC error takes no SeqNr
  task interlink_in_prp();
    bit [15:0] first;
    dmp_hsr_tap_job jobs[3];
    bit [15:0] expected[3];
    env.configure(1'b1);
    read_seq_counter(first);
    jobs[0]  = env.send(PORT_I, hsr(node(190), 16'h1234, 70));
    jobs[1]  = env.send(PORT_I, interlink(node(191), 80), 0, 1'b1);
    jobs[2]  = env.send(PORT_I, interlink(node(192), 90));
    expected = '{first, 16'h0, first + 16'h1};
    env.wait_verdicts();
    foreach (jobs[i]) begin
      corner_end_seen_t seen;
      string what = $sformatf("frame %0d from I in PRP", i);
      bit good = i != 1;
      hand_checks++;
      if (!end_of(PORT_I, jobs[i], seen)) hand_fail({what, ": no end verdict"});
      else if (seen.dest != (good ? 3'b011 : 3'b000) ||
               seen.edit != (good ? EDIT_ADD : EDIT_NONE) ||
               seen.reason != (good ? REASON_ACCEPT : REASON_MAC_ERROR) ||
               (good && seen.seq != expected[i]))
        hand_fail($sformatf(
                  "%s: dest %03b edit %0d %s seq %04h, expected dest %03b edit %0d %s seq %04h",
                  what,
                  seen.dest,
                  seen.edit,
                  seen.reason.name(),
                  seen.seq,
                  good ? 3'b011 : 3'b000,
                  good ? 2 : 0,
                  good ? "ACCEPT" : "MAC_ERROR",
                  expected[i]
                  ));
    end
    progress("HSR-tagged and errored frames from I in PRP checked");
  endtask

  task body();
    next_seq = 16'h3000;
    walk_da(1'b0);
    walk_da(1'b1);
    tags_hidden();
    trailer_limits(1'b0);
    trailer_limits(1'b1);
    lan_ids();
    interlink_in_prp();
    env.read_counters();
  endtask
endclass
