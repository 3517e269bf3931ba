// Random FORGET_TIME changes under traffic with repeated keys

class hsr_top_random_forget extends dmp_hsr_top_test;
  localparam int POOL_BUCKETS = 12;
  localparam int POOL_KEYS = 36;

  int buckets[POOL_BUCKETS];
  bit [47:0] pool_sources[POOL_KEYS];
  bit [15:0] pool_seqs[POOL_KEYS];
  int recent[$];
  int fresh_upper;
  int forget_writes[string];
  int write_runs;

  // Copies held back until shortly before their start, so that a late copy does not
  // hold up its tap queue
  dmp_hsr_tap_job later_jobs[$];
  int later_ports[$];

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Keys of a few buckets, three of them in each
  function void make_pool();
    for (int b = 0; b < POOL_BUCKETS; b++) buckets[b] = $urandom_range(0, NUM_BUCKETS - 1);
    for (int k = 0; k < POOL_KEYS; k++) begin
      pool_sources[k] = node(30 + k % 4);
      pool_seqs[k] =
          dmp_hsr_seq_in_bucket(pool_sources[k], 6'($urandom), 10'(buckets[k%POOL_BUCKETS]));
    end
  endfunction

  function dmp_hsr_frame copy(bit [47:0] source, bit [15:0] seq, int length, bit [3:0] lan);
    dmp_hsr_frame result = ring_frame(source, seq, length, lan);
    result.vlan_tagged = 1'b0;
    return result;
  endfunction

  function void send_later(int port, dmp_hsr_model_octets_t octets, longint start,
                           bit mac_error = 1'b0);
    dmp_hsr_tap_job job = new(octets);
    int index = later_jobs.size();
    job.start_cycle = start;
    job.mac_error   = mac_error;
    while (index > 0 && later_jobs[index-1].start_cycle > start) index--;
    later_jobs.insert(index, job);
    later_ports.insert(index, port);
  endfunction

  function void release_due();
    while (later_jobs.size() != 0 && later_jobs[0].start_cycle <= env.cycle() + 40) begin
      env.taps[later_ports[0]].queue_job(later_jobs.pop_front());
      void'(later_ports.pop_front());
    end
  endfunction

  // One key on the ring: copies on A and B, near each other or far apart, some missing,
  // repeated or faulty
  task key_frames(int key, longint now);
    bit [47:0] source = pool_sources[key];
    bit [15:0] seq = pool_seqs[key];
    int length = $urandom_range(0, 99) < 10 ? $urandom_range(24, 40) : $urandom_range(60, 300);
    int choice = $urandom_range(0, 99);
    int skew;
    int copies = $urandom_range(0, 99) < 75 ? 3 : $urandom_range(1, 2);
    bit b_first = $urandom_range(0, 1);
    dmp_hsr_frame copy_a = copy(source, seq, length, LAN_ID_A);
    dmp_hsr_frame copy_b = copy(source, seq, length, LAN_ID_B);
    if (choice < 25) skew = $urandom_range(0, 24);
    else if (choice < 65) skew = $urandom_range(25, 600);
    else if (choice < 85) skew = $urandom_range(600, 6000);
    else skew = $urandom_range(6000, 20000);
    if ($urandom_range(0, 99) < 4) copy_a.lsdu_error = 1;
    if ($urandom_range(0, 99) < 4) copy_b.lsdu_error = -1;
    if (copies[0])
      send_later(PORT_A, copy_a.octets(), b_first ? now + skew : now, $urandom_range(0, 99) < 4);
    if (copies[1])
      send_later(PORT_B, copy_b.octets(), b_first ? now : now + skew, $urandom_range(0, 99) < 4);

    // The same copy once more, on the same port
    if ($urandom_range(0, 99) < 12) begin
      dmp_hsr_frame again = b_first ? copy_b : copy_a;
      send_later(b_first ? PORT_B : PORT_A, again.octets(), now + $urandom_range(40, 8000));
    end
    recent.push_back(key);
    if (recent.size() > 6) void'(recent.pop_front());
  endtask

  // Frame from I, whose own copies come back around the HSR ring
  task own_frame(longint now);
    int length = $urandom_range(60, 200);
    dmp_hsr_frame host_frame = frame(ENCAP_NONE, node(100), 16'h0, length);
    bit bad = $urandom_range(0, 99) < 5;
    send_later(PORT_I, host_frame.octets(), now, bad);
    if (bad) return;
    if (!prp_traffic) begin
      dmp_hsr_frame back_a = copy(node(100), interlink_seq, length + 6, LAN_ID_A);
      dmp_hsr_frame back_b = copy(node(100), interlink_seq, length + 6, LAN_ID_B);
      if ($urandom_range(0, 3) != 0)
        send_later(PORT_A, back_a.octets(), now + $urandom_range(150, 3000));
      if ($urandom_range(0, 3) != 0)
        send_later(PORT_B, back_b.octets(), now + $urandom_range(150, 3000));
    end
    interlink_seq++;
  endtask

  // New keys in one pool bucket on A only, to fill it
  task fill(longint now);
    int bucket = buckets[$urandom_range(0, POOL_BUCKETS-1)];
    repeat ($urandom_range(
        2, 6
    )) begin
      bit [47:0] source = node(40 + $urandom_range(0, 3));
      bit [15:0] seq = dmp_hsr_seq_in_bucket(source, 6'(fresh_upper++), 10'(bucket));
      dmp_hsr_frame single = copy(source, seq, $urandom_range(60, 120), LAN_ID_A);
      send_later(PORT_A, single.octets(), now);
      now += $urandom_range(40, 200);
    end
  endtask

  task traffic_events(int events);
    longint now = env.cycle() + 8;
    traffic_running = 1'b1;
    for (int i = 0; i < events; i++) begin
      int choice = $urandom_range(0, 99);
      if (now < env.cycle() + 8) now = env.cycle() + 8;
      if (choice < 55) key_frames($urandom_range(0, POOL_KEYS - 1), now);
      else if (choice < 70 && recent.size() != 0)
        key_frames(recent[$urandom_range(0, recent.size()-1)], now);
      else if (choice < 82) own_frame(now);
      else if (choice < 90) fill(now);
      else now += $urandom_range(2000, 12000);
      now += $urandom_range(30, 300);
      while (now > env.cycle() + 300) begin
        env.wait_cycles(20);
        release_due();
      end
      release_due();
    end
    while (later_jobs.size() != 0) begin
      env.wait_cycles(20);
      release_due();
    end
    traffic_running = 1'b0;
  endtask

  function bit [31:0] forget_value();
    int choice = $urandom_range(0, 99);
    if (choice < 20) return 0;
    if (choice < 40) return 1;
    if (choice < 55) return $urandom_range(2, 3);
    if (choice < 70) return $urandom_range(4, 64);
    if (choice < 85) return 32'(FORGET_TIME_RESET);
    return (1 << FORGET_W) - 1;
  endfunction

  task write_forget(bit [31:0] value);
    env.host.write(REG_FORGET_TIME, value);
    forget_writes[value==0?"0" : value<4?"1 to 3" : value<65?"4 to 64" : "large"]++;
  endtask

  // FORGET_TIME written up and down while the table holds entries, now and then in a
  // run of writes a few cycles apart, so that writes meet token slots
  task forget_writes_loop();
    while (traffic_running) begin
      env.wait_cycles($urandom_range(300, 8000));
      if (!traffic_running) break;
      if ($urandom_range(0, 5) == 0) begin
        repeat ($urandom_range(
            10, 40
        )) begin
          write_forget($urandom_range(0, 1) ? 0 : forget_value());
          env.wait_cycles($urandom_range(10, 38));
        end
        write_runs++;
      end else write_forget(forget_value());
    end
  endtask

  // Pool buckets and counters read back while traffic runs
  task host_reads();
    bit [31:0] words[4*NUM_WAYS];
    env.wait_cycles(20);
    while (traffic_running) begin
      env.wait_cycles($urandom_range(200, 1500));
      if (!traffic_running) break;
      env.host.read_bucket(buckets[$urandom_range(0, POOL_BUCKETS-1)], words);
      if ($urandom_range(0, 3) == 0)
        env.host.read(REG_COUNTERS + 12'(4 * $urandom_range(0, NUM_COUNTERS - 1)), words[0]);
    end
  endtask

  task phase(string name, bit prp, bit cut_through, int events);
    prp_traffic = prp;
    fcs = $urandom_range(0, 1);
    traffic_defaults();
    vlan_percent = 0;
    env.configure(prp, cut_through, fcs, $urandom_range(0, 1), 3'($urandom));
    read_seq_counter(interlink_seq);
    traffic_running = 1'b1;
    fork
      traffic_events(events);
      forget_writes_loop();
      host_reads();
    join
    env.wait_verdicts();
    progress($sformatf(
             "%s: %0d table inserts, %0d evictions, %0d swept so far",
             name,
             env.model.inserts,
             env.model.evictions,
             env.model.sweeps_freed
             ));
    env.read_counters();
    for (int b = 0; b < POOL_BUCKETS; b++) env.read_bucket(buckets[b]);
    env.check_table(24);
  endtask

  task body();
    env.reset(8);
    env.wait_ready();
    env.host.write(REG_IRQ_ENABLE, 32'h1);
    make_pool();

    phase("HSR with cut-through", 1'b0, 1'b1, 700);
    phase("HSR without cut-through", 1'b0, 1'b0, 500);
    phase("PRP", 1'b1, 1'b1, 600);
    phase("HSR with cut-through again", 1'b0, 1'b1, 700);

    foreach (forget_writes[name])
      progress($sformatf("FORGET_TIME written %s: %0d times", name, forget_writes[name]));
    progress($sformatf("%0d runs of FORGET_TIME writes a few cycles apart", write_runs));
    env.require_cover('{"insert into an expired way", "insert by eviction", "sweep frees an entry",
                      "KIND_A_HEAD and KIND_B_HEAD of one key in adjacent slots",
                      "take-back clears flags", "insert into the expired way of its own key",
                      "good end token misses its head token's entry", "live eviction"});
  endtask
endclass
