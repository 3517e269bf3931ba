// Runs of frames of two subscriptions in consecutive slots on all eight ports

class corner_traffic_slot_chain extends dmp_corner_test;
  localparam int ROUNDS = 60;
  localparam int ROUND_CYCLES = 81;
  localparam bit [31:0] LONG_TAL = 32'd60000;

  // Classification state of each stream, worked out from the class table
  dmp_ied_frame streams[2];
  int subs[2] = '{650, 651};
  bit [31:0] conf_revs[2] = '{32'd7, 32'hFFFF_FFF0};
  bit state_valid[2];
  bit [31:0] state_st[2];
  bit [31:0] state_sq[2];

  // Counters of the last frame each publisher sent
  bit [31:0] sent_st[2];
  bit [31:0] sent_sq[2];
  int kinds[string];

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  static function bit [31:0] distance(bit [31:0] stored, bit [31:0] received);
    return received - stored - ((received < stored) ? 32'd1 : 32'd0);
  endfunction

  static function bit [31:0] next_count(bit [31:0] value);
    return (value == 32'hFFFF_FFFF) ? 32'd1 : value + 32'd1;
  endfunction

  // Reason of a frame that passed its checks, with the state update
  function int classify(int s, bit [31:0] st_num, bit [31:0] sq_num);
    bit [31:0] st_distance = distance(state_st[s], st_num);
    bit [31:0] sq_distance = distance(state_sq[s], sq_num);
    if (!state_valid[s]) begin
      state_valid[s] = 1'b1;
      state_st[s] = st_num;
      state_sq[s] = sq_num;
      return REASON_INITIAL;
    end
    if (st_distance == 1 || (st_distance != 0 && st_distance < 32'h8000_0000)) begin
      state_st[s] = st_num;
      state_sq[s] = sq_num;
      return (st_distance == 1) ? REASON_NEW_EVENT : REASON_MISSED;
    end
    if (st_distance == 0 && sq_distance != 0 && sq_distance < 32'h8000_0000) begin
      state_sq[s] = sq_num;
      return REASON_RETRANSMISSION;
    end
    if (st_distance == 0 && sq_distance == 0) return REASON_DUPLICATE;
    return REASON_STALE;
  endfunction

  // One frame of a random kind, with its expected reason
  function dmp_ied_frame next_frame(int s, output int expected, output string kind);
    dmp_ied_frame frame;
    bit [31:0] st_num = sent_st[s];
    bit [31:0] sq_num = sent_sq[s];
    int roll = $urandom_range(0, 99);

    if (roll < 25) begin
      kind   = "retransmission";
      sq_num = next_count(sq_num);
    end else if (roll < 45) begin
      kind   = "new event";
      st_num = next_count(st_num);
      sq_num = 0;
    end else if (roll < 52) begin
      kind   = "missed";
      st_num = st_num + $urandom_range(2, 4);
      sq_num = 0;
    end else if (roll < 62) kind = "duplicate";
    else if (roll < 72) begin
      kind = "stale";
      if ($urandom_range(0, 1) == 0) st_num = st_num - 1;
      else sq_num = sq_num - 1;
    end else if (roll < 78) begin
      kind = "confRev";
    end else if (roll < 84) begin
      kind = "simulation";
    end else if (roll < 90) begin
      kind = "ndsCom";
    end else begin
      kind   = "sqNum far ahead";
      sq_num = sq_num + $urandom_range(2, 1000);
    end
    kinds[kind]++;

    frame = counters(streams[s], st_num, sq_num, LONG_TAL);
    frame.conf_rev = conf_revs[s];
    if (kind == "confRev") begin
      frame.conf_rev = conf_revs[s] ^ (32'd1 << $urandom_range(0, 31));
      expected = REASON_CONFREV;
    end else if (kind == "simulation") begin
      frame.has_simulation = 1'b1;
      frame.simulation = 1'b1;
      expected = REASON_SIMULATION;
    end else if (kind == "ndsCom") begin
      frame.has_ndscom = 1'b1;
      frame.ndscom = 1'b1;
      expected = REASON_NDSCOM;
    end else begin
      expected = classify(s, st_num, sq_num);
      if (kind inside {"retransmission", "new event", "missed", "sqNum far ahead"}) begin
        sent_st[s] = st_num;
        sent_sq[s] = sq_num;
      end
    end
    return frame;
  endfunction

  task body();
    longint base;
    longint s0;
    int offset;
    int expected;
    int s;
    string kind;
    dmp_ied_frame frame;

    for (int i = 0; i < 2; i++) begin
      streams[i] = make_stream(80 + i, i[0]);
      streams[i].gocb_ref = $sformatf("C%0d/LLN0$GO$g", i);
      streams[i].dat_set = $sformatf("C%0d/LLN0$d", i);
      subscribe(streams[i], subs[i], conf_revs[i]);
    end
    sent_st = '{32'd1, 32'hFFFF_FFFD};
    sent_sq = '{32'd0, 32'hFFFF_FFFE};
    reader_enabled = 1'b1;

    // Eight port slots in a row, starting at a random slot, so some runs span the host slot
    base = env.model.next_slot(vif.cycle + 300, HOST_SLOT);
    for (int round = 0; round < ROUNDS; round++) begin
      offset = $urandom_range(0, SLOT_PERIOD - 1);
      for (int k = 0; k < SLOT_PERIOD; k++) begin
        s0 = base + ROUND_CYCLES * round + offset + k;
        if (slot_of(s0) == HOST_SLOT) continue;
        s = ($urandom_range(0, 99) < 70) ? 0 : 1;
        frame = next_frame(s, expected, kind);
        plan_s0(frame, s0, expected, $sformatf(
                "round %0d slot %0d subscription %0d %s", round, slot_of(s0), subs[s], kind));
      end
    end
    note($sformatf("%0d frames planned in %0d runs", plans.size(), ROUNDS));
    foreach (kinds[name]) note($sformatf("%0d %s", kinds[name], name));
    check_plans();
    foreach (subs[i]) state_read(subs[i]);
    quiesce();
    note($sformatf("%0d frames checked", expectations_checked));
  endtask
endclass
