// Both copies in adjacent slots of one period

class hsr_corner_adjacent_slots extends dmp_hsr_corner_test;
  int adjacent_heads;
  int adjacent_ends;
  int b_end_first;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // One pair, B starting skew cycles after A, with the outcome worked from the slot order
  task one_pair(bit prp, bit cut_through, bit [15:0] seq, longint start, int skew);
    dmp_hsr_model_octets_t octets_a;
    dmp_hsr_model_octets_t octets_b;
    dmp_hsr_tap_job job_a;
    dmp_hsr_tap_job job_b;
    dmp_hsr_tap_job job_loop;
    longint end_a;
    longint end_b;
    longint head_a;
    longint head_b;
    bit a_first;
    string what = $sformatf("%s seq %04h skew %0d", prp ? "PRP" : "HSR", seq, skew);

    octets_a = prp ? this.prp(node(1), seq, LAN_ID_A) : hsr(node(1), seq, 64, 4'h1);
    octets_b = prp ? this.prp(node(1), seq, LAN_ID_B) : hsr(node(1), seq, 64, 4'h0);
    job_a = env.send_at(PORT_A, octets_a, start);
    job_b = env.send_at(PORT_B, octets_b, start + skew);

    // A third copy on A, a loop, once both have gone
    if (!prp) job_loop = env.send_at(PORT_A, octets_a, start + 120);
    env.wait_until(start + 200);
    env.wait_cycles(30);

    // Slots of the four tokens from the cycles as driven
    head_a = slot_for(KIND_A_HEAD, job_a.seq_cycle);
    head_b = slot_for(KIND_B_HEAD, job_b.seq_cycle);
    end_a  = slot_for(KIND_A_END, job_a.tlast_cycle);
    end_b  = slot_for(KIND_B_END, job_b.tlast_cycle);
    if (head_b - head_a == 2) adjacent_heads++;
    if (end_b - end_a == 2) adjacent_ends++;
    if (end_b < end_a) b_end_first++;
    a_first = end_a < end_b;

    if (prp) begin
      expect_end({what, " A"}, PORT_A, job_a, a_first ? 3'b100 : 3'b000,
                 a_first ? REASON_ACCEPT : REASON_DUPLICATE);
      expect_end({what, " B"}, PORT_B, job_b, a_first ? 3'b000 : 3'b100,
                 a_first ? REASON_DUPLICATE : REASON_ACCEPT);
      return;
    end
    if (cut_through) begin
      expect_head({what, " A"}, PORT_A, job_a, 1'b1, REASON_ACCEPT);
      expect_head({what, " B"}, PORT_B, job_b, 1'b1, REASON_ACCEPT);
      expect_end({what, " A"}, PORT_A, job_a, a_first ? 3'b100 : 3'b000,
                 a_first ? REASON_ACCEPT : REASON_DUPLICATE);
      expect_end({what, " B"}, PORT_B, job_b, a_first ? 3'b000 : 3'b100,
                 a_first ? REASON_DUPLICATE : REASON_ACCEPT);
      expect_head({what, " loop"}, PORT_A, job_loop, 1'b0, REASON_DUPLICATE);
    end else begin
      expect_end({what, " A"}, PORT_A, job_a, a_first ? 3'b110 : 3'b010,
                 a_first ? REASON_ACCEPT : REASON_DUPLICATE);
      expect_end({what, " B"}, PORT_B, job_b, a_first ? 3'b001 : 3'b101,
                 a_first ? REASON_DUPLICATE : REASON_ACCEPT);
    end
    expect_end({what, " loop"}, PORT_A, job_loop, 3'b000, REASON_DUPLICATE);
  endtask

  task body();
    bit [15:0] seq = 16'h4000;
    for (int mode = 0; mode < 3; mode++) begin
      bit prp = mode == 2;
      bit cut_through = mode == 0;
      env.configure(prp, cut_through);
      adjacent_heads = 0;
      adjacent_ends = 0;
      b_end_first = 0;

      // Every phase of the period, B a few cycles ahead of or behind A
      for (int phase = 0; phase < SLOT_PERIOD; phase++) begin
        for (int skew = -3; skew <= 3; skew++) begin
          longint start = beat_for_slot(KIND_A_HEAD, env.cycle() + 40) - 8 + phase;
          one_pair(prp, cut_through, seq, start, skew);
          seq++;
        end
      end
      settle($sformatf(
             "%s, cut-through %0d: %0d pairs, %0d with adjacent head slots, %0d with adjacent end slots, %0d with B ending first",
             prp ? "PRP" : "HSR",
             cut_through,
             SLOT_PERIOD * 7,
             adjacent_heads,
             adjacent_ends,
             b_end_first
             ));
      if ((!prp && cut_through && adjacent_heads == 0) || adjacent_ends == 0 || b_end_first == 0)
        error("the pairs did not reach adjacent slots of one period");
    end
    env.check_table(32);
  endtask
endclass
