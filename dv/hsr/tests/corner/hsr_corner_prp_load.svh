// PRP counters under load, one LAN silent and both LANs healthy

class hsr_corner_prp_load extends dmp_hsr_corner_test;
  localparam int SPACING = 54;
  localparam int FRAMES = 12000;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // One frame per tap every 54 cycles from a few nodes, both LANs or A alone
  task run_load(bit silent_b, int skew_max, int frames);
    dmp_hsr_prp_node nodes[8];
    dmp_hsr_copy copies[$];
    longint start = env.cycle() + 50;
    foreach (nodes[i]) begin
      nodes[i] = new($sformatf("ied%0d", i), node(200 + i));
      nodes[i].goose = 1'b0;
      nodes[i].payload_min = 40;
      nodes[i].payload_max = 40;
      nodes[i].next_seq = 16'($urandom);
      nodes[i].skew_min = 0;
      nodes[i].skew_max = skew_max;
      nodes[i].silent_lan = silent_b ? PORT_B : -1;
    end
    plan = new(SPACING - 30);
    plan.reset_ports(start);
    for (int i = 0; i < frames; i++) begin
      copies.delete();
      nodes[i%8].emit(start + longint'(i) * SPACING, copies);
      foreach (copies[c]) begin
        void'(plan.place(copies[c]));
        void'(send_copy(copies[c]));
      end
      if (i % 2000 == 1999) progress($sformatf("%0d frames queued", i + 1));
      while (start + longint'(i) * SPACING > env.cycle() + 1000) env.wait_cycles(200);
    end
    env.wait_verdicts();
  endtask

  task body();
    bit [31:0] unique_a;
    bit [31:0] unique_b;
    bit [31:0] live;
    bit [31:0] live_before;
    env.configure(1'b1, 1'b1);

    // LAN B silent at line rate, far above 10,240 frames/s, so entries leave by eviction
    run_load(1'b1, 0, FRAMES);
    read_counter(CNT_UNIQUE_A, unique_a);
    read_counter(CNT_UNIQUE_B, unique_b);
    read_counter(CNT_LIVE_EVICT, live);
    env.read_counters();
    progress($sformatf(
             "LAN B silent: %0d frames, CntUniqueA %0d, CntUniqueB %0d, CNT_LIVE_EVICT %0d",
             FRAMES,
             unique_a,
             unique_b,
             live
             ));
    hand_checks++;
    if (unique_a < FRAMES - NUM_BUCKETS * NUM_WAYS || unique_a > FRAMES)
      hand_fail($sformatf(
                "CntUniqueA %0d, expected between %0d and %0d",
                unique_a,
                FRAMES - NUM_BUCKETS * NUM_WAYS,
                FRAMES
                ));
    hand_checks++;
    if (live != unique_a)
      hand_fail("every unique entry left live, so CNT_LIVE_EVICT must equal CntUniqueA");
    if (unique_b != 0) hand_fail("CntUniqueB counted with LAN B silent");
    env.check_table(16);

    // Both LANs healthy at the same load: no live eviction
    env.write_ctrl(1'b0, 1'b1);
    env.host.write(REG_TABLE_CMD, 32'h0002_0000);
    env.wait_cycles(1200);
    env.write_ctrl(1'b1, 1'b1);
    read_counter(CNT_LIVE_EVICT, live_before);
    read_counter(CNT_UNIQUE_A, unique_a);
    run_load(1'b0, 100, FRAMES);
    read_counter(CNT_LIVE_EVICT, live);
    expect_counter(CNT_UNIQUE_A, unique_a);
    expect_counter(CNT_UNIQUE_B, 0);
    hand_checks++;
    if (live != live_before)
      hand_fail($sformatf(
                "CNT_LIVE_EVICT went from %0d to %0d with both LANs healthy", live_before, live));
    env.read_counters();
    progress($sformatf(
             "both LANs healthy: %0d frames, CNT_LIVE_EVICT %0d before and %0d after",
             FRAMES,
             live_before,
             live
             ));
    env.check_table(16);
  endtask
endclass
