// Ring and LAN node models with every fault, against the model

class hsr_corner_publishers extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  task send_all(ref dmp_hsr_copy copies[$]);
    plan.reset_ports(env.cycle() + 20);
    plan.place_all(copies);
    foreach (copies[i]) begin
      void'(send_copy(copies[i]));
      while (copies[i].start_cycle > env.cycle() + 1500) env.wait_cycles(100);
    end
    copies.delete();
  endtask

  task body();
    dmp_hsr_ring_node rings[6];
    dmp_hsr_prp_node lans[6];
    dmp_hsr_interlink_node own;
    dmp_hsr_copy copies[$];
    longint now;
    bit [31:0] seq_counter;

    // HSR ring nodes, steady and bursty, with every fault
    env.configure(1'b0, 1'b1, 1'b0, 1'b0, 3'd2);
    env.host.read(REG_SEQ_COUNTER, seq_counter);
    foreach (rings[i]) begin
      rings[i] = new($sformatf("ring%0d", i), node(130 + i));
      rings[i].next_seq = 16'($urandom);
      rings[i].vlan_tagged = i == 2;
      rings[i].traffic = new(160, 3000);
      rings[i].traffic.steady = i % 2 == 0;
      rings[i].traffic.steady_interval = 300 + i * 50;
      rings[i].traffic.event_percent = 15;
      rings[i].skew_min = -2000;
      rings[i].skew_max = 2000;
      rings[i].lose_percent = 5;
      rings[i].duplicate_percent = 5;
      rings[i].reorder_percent = 5;
      rings[i].corrupt_percent = 5;
      rings[i].seq_error_percent = 5;
      rings[i].loop_percent = 5;
      rings[i].loop_delay = 3000;
    end
    own = new("own", node(139));
    own.expected_seq = seq_counter[15:0];
    own.net_id = 3'd2;
    own.return_percent = 70;
    own.return_max = 6000;
    own.link_local_percent = 5;
    own.tagged_percent = 3;
    own.corrupt_percent = 3;
    now = env.cycle() + 50;
    for (int i = 0; i < 1200; i++) begin
      dmp_hsr_ring_node ring = rings[i%6];
      ring.emit(now, copies);
      if (i % 4 == 0) own.emit(now + 20, copies);
      now += ring.traffic.next_gap() / 6;
      if (copies.size() > 60) send_all(copies);
      if (i % 300 == 299) progress($sformatf("%0d ring frames made", i + 1));
    end
    foreach (rings[i]) rings[i].flush(copies);
    send_all(copies);
    env.wait_verdicts();
    foreach (rings[i]) progress(rings[i].summary());
    progress(own.summary());
    env.read_counters();
    env.check_table(32);

    // PRP nodes with lost copies, a silent LAN, wrong LanIds and missing trailers
    env.configure(1'b1, 1'b1);
    foreach (lans[i]) begin
      lans[i] = new($sformatf("lan%0d", i), node(140 + i));
      lans[i].next_seq = 16'($urandom);
      lans[i].vlan_tagged = i == 1;
      lans[i].goose = i % 2 == 0;
      if (i % 3 != 0) begin
        lans[i].traffic = new(160, 3000);
        lans[i].traffic.event_percent = 15;
      end
      lans[i].skew_min = -2000;
      lans[i].skew_max = 2000;
      lans[i].lose_a_percent = 5;
      lans[i].lose_b_percent = 5;
      lans[i].silent_lan = i == 4 ? PORT_A : i == 5 ? PORT_B : -1;
      lans[i].wrong_lan_percent = 5;
      lans[i].missing_trailer_percent = 5;
      lans[i].corrupt_percent = 5;
      lans[i].duplicate_percent = 5;
    end
    own.prp = 1'b1;
    now = env.cycle() + 50;
    for (int i = 0; i < 1200; i++) begin
      lans[i%6].emit(now, copies);
      if (i % 4 == 0) own.emit(now + 20, copies);
      now += $urandom_range(40, 400);
      if (copies.size() > 60) send_all(copies);
      if (i % 300 == 299) progress($sformatf("%0d LAN frames made", i + 1));
    end
    send_all(copies);
    env.wait_verdicts();
    foreach (lans[i]) progress(lans[i].summary());
    env.read_counters();
    env.check_table(32);
  endtask
endclass
