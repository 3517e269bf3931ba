// Duplicates and own frames at line rate on all three taps

class hsr_corner_duplicate_target extends dmp_hsr_corner_test;
  localparam int SPACING = 54;
  localparam int SKEW_SLOTS = 148;
  localparam int RING_NODES = 24;
  localparam int RETURN_PERCENT = 25;

  // One copy waiting for its verdicts
  typedef struct {
    dmp_hsr_tap_job job;
    int port;
    bit second;
    bit own;
  } pending_t;

  int slots = 67000;
  dmp_hsr_copy reserved[NUM_RING][int];
  bit [15:0] ring_seq[RING_NODES];
  bit [15:0] own_seq;
  pending_t pending[$];

  // Figures
  int frames_sent;
  int second_copies;
  int duplicates_passed;
  int own_copies;
  int own_removed;
  int first_missed;
  int skew_max_seen;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
    void'($value$plusargs("SLOTS=%d", slots));
  endfunction

  function dmp_hsr_frame ring_frame(int index, bit [15:0] seq, bit lan_b);
    dmp_hsr_frame result = frame(ENCAP_HSR, node(150 + index), seq, 64);
    result.path = {3'd1, lan_b};
    return result;
  endfunction

  // First free slot of a ring tap at or after a wanted slot
  function int free_slot(int port, int wanted);
    while (reserved[port].exists(wanted)) wanted++;
    return wanted;
  endfunction

  // Reserve the wanted slot or the nearest free one within 100 us of the first copy
  function void reserve(int port, int slot, dmp_hsr_copy copy, int first_slot);
    int taken = free_slot(port, slot);
    if (taken > first_slot + SKEW_SLOTS) begin
      taken = slot - 1;
      while (taken > first_slot + 1 && reserved[port].exists(taken)) taken--;
    end
    reserved[port][taken] = copy;
    if (taken - first_slot > skew_max_seen) skew_max_seen = taken - first_slot;
  endfunction

  // Verdicts of copies whose end verdict is due
  function void collect(bit all);
    while (pending.size() != 0 &&
           (all || pending[0].job.tlast_cycle >= 0 &&
            pending[0].job.tlast_cycle + END_LATENCY + 4 < env.cycle())) begin
      pending_t item = pending.pop_front();
      corner_head_seen_t head;
      corner_end_seen_t last;
      bit has_head = head_of(item.port, item.job, head);
      bit has_end = end_of(item.port, item.job, last);
      if (!has_end) first_missed++;
      if (item.own) begin
        own_copies++;
        if (has_end && last.reason == REASON_OWN && last.dest == '0 && !(has_head && head.forward))
          own_removed++;
      end else if (item.second) begin
        second_copies++;
        if (has_end && last.dest.to_i) duplicates_passed++;
      end
      if (has_head) heads_seen[item.port].delete(item.job.seq_cycle + HEAD_LATENCY);
      if (has_end) ends_seen[item.port].delete(item.job.tlast_cycle + END_LATENCY);
    end
  endfunction

  function void track(int port, dmp_hsr_tap_job job, bit second, bit own);
    pending.push_back('{job: job, port: port, second: second, own: own});
    frames_sent++;
  endfunction

  task body();
    longint base;
    bit [31:0] data;
    longint started = env.cycle();
    real rate;

    env.max_cycles = longint'(slots) * SPACING + 500_000;
    fcs = 1'b1;
    env.configure(1'b0, 1'b1, 1'b1);
    env.host.read(REG_SEQ_COUNTER, data);
    own_seq = data[15:0];
    foreach (ring_seq[i]) ring_seq[i] = 16'($urandom);

    // One frame per tap in every 54-cycle slot
    base = env.cycle() + 40;
    for (int slot = 0; slot < slots; slot++) begin
      longint cycle = base + longint'(slot) * SPACING;

      // Ring taps: a reserved copy, else the first copy of a new frame
      for (int port = PORT_A; port <= PORT_B; port++) begin
        longint start = cycle + (port == PORT_B ? 27 : 0);
        dmp_hsr_tap_job job;
        if (reserved[port].exists(slot)) begin
          dmp_hsr_copy copy = reserved[port][slot];
          reserved[port].delete(slot);
          job = env.send_at(port, copy.frame.octets(), start);
          track(port, job, copy.kind == COPY_SECOND, copy.kind == COPY_OWN_RETURN);
        end else begin
          int index = $urandom_range(0, RING_NODES - 1);
          bit [15:0] seq = ring_seq[index]++;
          dmp_hsr_frame first = ring_frame(index, seq, port == PORT_B);
          dmp_hsr_frame second = ring_frame(index, seq, port == PORT_A);
          dmp_hsr_copy copy = new("ring", 1 - port, COPY_SECOND, second, 0);
          job = env.send_at(port, first.octets(), start);
          track(port, job, 1'b0, 1'b0);
          reserve(1 - port, slot + $urandom_range(1, SKEW_SLOTS - 4), copy, slot);
        end
      end

      // Interlink: a frame of the switch, a quarter of them back around the ring
      begin
        dmp_hsr_frame   host_frame = frame(ENCAP_NONE, node(149), 16'h0, 64);
        dmp_hsr_tap_job job = env.send_at(PORT_I, host_frame.octets(), cycle + 13);
        track(PORT_I, job, 1'b0, 1'b0);
        if ($urandom_range(0, 99) < RETURN_PERCENT) begin
          dmp_hsr_frame back = frame(ENCAP_HSR, node(149), own_seq, 70);
          dmp_hsr_copy  copy_a;
          dmp_hsr_copy  copy_b;
          back.payload = host_frame.payload;
          back.path = 4'h3;
          copy_a = new("own", PORT_A, COPY_OWN_RETURN, back, 0);
          copy_b = new("own", PORT_B, COPY_OWN_RETURN, back, 0);
          reserve(PORT_A, slot + $urandom_range(2, SKEW_SLOTS - 2), copy_a, slot);
          reserve(PORT_B, slot + $urandom_range(2, SKEW_SLOTS - 2), copy_b, slot);
        end
        own_seq++;
      end

      // Keep about 2,000 cycles of frames queued, and count what is done
      while (cycle > env.cycle() + 2000) begin
        env.wait_cycles(500);
        collect(1'b0);
      end
      if (slot % 10000 == 9999)
        progress($sformatf(
                 "%0d slots, %0d frames: %0d of %0d second copies passed, %0d of %0d own copies removed",
                 slot + 1,
                 frames_sent,
                 duplicates_passed,
                 second_copies,
                 own_removed,
                 own_copies
                 ));
    end

    // Drain the copies still reserved past the last slot
    for (int slot = slots; reserved[PORT_A].num() != 0 || reserved[PORT_B].num() != 0; slot++) begin
      longint cycle = base + longint'(slot) * SPACING;
      for (int port = PORT_A; port <= PORT_B; port++) begin
        if (reserved[port].exists(slot)) begin
          dmp_hsr_copy copy = reserved[port][slot];
          dmp_hsr_tap_job job = env.send_at(
              port, copy.frame.octets(), cycle + (port == PORT_B ? 27 : 0)
          );
          reserved[port].delete(slot);
          track(port, job, copy.kind == COPY_SECOND, copy.kind == COPY_OWN_RETURN);
        end
      end
      while (cycle > env.cycle() + 2000) begin
        env.wait_cycles(500);
        collect(1'b0);
      end
    end
    env.wait_verdicts();
    collect(1'b1);

    // Figures against the targets
    rate = second_copies == 0 ? 1.0 : real'(duplicates_passed) / real'(second_copies);
    progress($sformatf(
             "%0d frames on three taps in %0d cycles, copies up to %0d slots (%0d us) apart",
             frames_sent,
             env.cycle() - started,
             skew_max_seen,
             skew_max_seen * SPACING / 80
             ));
    $display("MEASURE hsr_duplicates_passed=%0d of %0d copies (rate %.2e, target below 1e-4)",
             duplicates_passed, second_copies, rate);
    $display("MEASURE hsr_own_removed=%0d of %0d", own_removed, own_copies);
    if (frames_sent < 200_000) error($sformatf("only %0d frames sent", frames_sent));
    if (first_missed != 0) error($sformatf("%0d copies got no end verdict", first_missed));
    if (second_copies == 0 || rate >= 1.0e-4)
      error($sformatf("duplicate rate %.2e misses the target of 1e-4", rate));
    if (own_removed != own_copies)
      error($sformatf("%0d own copies not removed", own_copies - own_removed));
    if (skew_max_seen * SPACING > 8000)
      error($sformatf("copies drifted to %0d slots apart, more than 100 us", skew_max_seen));
    env.read_counters();
    env.print_counters();
  endtask
endclass
