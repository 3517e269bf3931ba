// A token of the same bucket at each distance behind a write-back

class hsr_corner_writeback_distance extends dmp_hsr_corner_test;
  // Relations of the second key to the first
  typedef enum int {
    SAME_KEY,
    SAME_BUCKET,
    OWN_RETURN
  } relation_e;

  typedef struct {
    int port;
    int length;
    longint start;
  } placement_t;

  // Pairs of token kinds reached at each distance, by relation
  int covered[relation_e][int][string];
  int combos_sent;
  bit [15:0] own_seq;
  bit prp_mode;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  function dmp_hsr_kind_e head_kind(int port);
    return port == PORT_A ? KIND_A_HEAD : KIND_B_HEAD;
  endfunction

  function dmp_hsr_kind_e end_kind(int port);
    return port == PORT_A ? KIND_A_END : port == PORT_B ? KIND_B_END : KIND_I_END;
  endfunction

  // Tokens of a frame as slot and kind, the head only where it reaches the table
  function void tokens_of(placement_t frame, ref longint slots[$], ref dmp_hsr_kind_e kinds[$]);
    longint tlast = frame.start + (frame.length + 1) / 2 - 1;
    slots.delete();
    kinds.delete();
    if (!prp_mode && frame.port != PORT_I && frame.length >= 18) begin
      slots.push_back(slot_for(head_kind(frame.port), frame.start + 8));
      kinds.push_back(head_kind(frame.port));
    end
    if (!(prp_mode && frame.port == PORT_I)) begin
      slots.push_back(slot_for(end_kind(frame.port), tlast));
      kinds.push_back(end_kind(frame.port));
    end
  endfunction

  // Two frames on one tap must not overlap and must keep the tap rule
  function bit feasible(placement_t first, placement_t second);
    longint first_tlast = first.start + (first.length + 1) / 2 - 1;
    longint second_tlast = second.start + (second.length + 1) / 2 - 1;
    if (first.port != second.port) return 1'b1;
    if (second.start <= first_tlast + 1) return 1'b0;
    if (second_tlast - first_tlast < TAP_MIN_SPACING) return 1'b0;
    if (second.start + 8 - (first.start + 8) < TAP_MIN_SPACING) return 1'b0;
    return 1'b1;
  endfunction

  // New coverage that a pair of frames would add
  function int score(placement_t first, placement_t second, relation_e relation, bit record);
    longint slots_first[$];
    longint slots_second[$];
    dmp_hsr_kind_e kinds_first[$];
    dmp_hsr_kind_e kinds_second[$];
    int added = 0;
    tokens_of(first, slots_first, kinds_first);
    tokens_of(second, slots_second, kinds_second);
    foreach (slots_first[i]) begin
      foreach (slots_second[j]) begin
        longint distance = (slots_second[j] - slots_first[i]) / 2;
        string  pair = {kinds_first[i].name(), ">", kinds_second[j].name()};
        if (distance < 1 || distance > 6) continue;
        if (relation == OWN_RETURN && kinds_first[i] != KIND_I_END) continue;
        if (!covered[relation].exists(
                int'(distance)
            ) || !covered[relation][int'(distance)].exists(
                pair
            ))
          added++;
        if (record) covered[relation][int'(distance)][pair]++;
      end
    end
    return added;
  endfunction

  function dmp_hsr_model_octets_t ring_octets(bit [47:0] source, bit [15:0] seq, int port,
                                              int length);
    if (prp_mode) return prp(source, seq, port == PORT_A ? LAN_ID_A : LAN_ID_B, length);
    return hsr(source, seq, length, {3'd0, port == PORT_A});
  endfunction

  // Send one pair of frames and check what the specification fixes by itself
  task send_pair(placement_t first, placement_t second, relation_e relation, bit [15:0] seq);
    bit [47:0] source = node(30);
    bit [47:0] other_source = node(31);
    bit [15:0] other_seq;
    dmp_hsr_tap_job job_first;
    dmp_hsr_tap_job job_second;
    corner_end_seen_t seen_first;
    corner_end_seen_t seen_second;
    int delivered;
    dmp_hsr_model_octets_t octets_first;
    dmp_hsr_model_octets_t octets_second;

    // Keys of the two frames
    if (relation == OWN_RETURN) begin
      octets_first  = interlink(node(32), first.length);
      octets_second = hsr(node(32), own_seq, second.length, 4'h1);
      own_seq++;
    end else begin
      octets_first = ring_octets(source, seq, first.port, first.length);
      other_seq = relation == SAME_KEY ? seq :
          dmp_hsr_seq_in_bucket(other_source, 6'(seq >> 10) + 6'd1, dmp_hsr_bucket(source, seq));
      octets_second = ring_octets(relation == SAME_KEY ? source : other_source, other_seq,
                                  second.port, second.length);
    end
    job_first  = env.send_at(first.port, octets_first, first.start);
    job_second = env.send_at(second.port, octets_second, second.start);
    env.wait_until(second.start + second.length);
    env.wait_cycles(40);
    combos_sent++;

    // Exactly one delivery of one key, two of two keys, and an own frame removed
    delivered = 0;
    if (end_of(first.port, job_first, seen_first) && seen_first.dest.to_i && first.port != PORT_I)
      delivered++;
    if (end_of(second.port, job_second, seen_second) && seen_second.dest.to_i) delivered++;
    hand_checks++;
    case (relation)
      SAME_KEY:
      if (delivered != 1) hand_fail($sformatf("key %04h delivered %0d times", seq, delivered));
      SAME_BUCKET:
      if (delivered != 2)
        hand_fail(
            $sformatf(
            "two keys of bucket %0d delivered %0d times", dmp_hsr_bucket(source, seq), delivered));
      default: begin
        longint own_slot = slot_for(KIND_I_END, job_first.tlast_cycle);
        longint back_slot = slot_for(
            second.port == PORT_A ? KIND_A_END : KIND_B_END, job_second.tlast_cycle
        );
        dmp_hsr_reason_e reason = back_slot > own_slot ? REASON_OWN : REASON_ACCEPT;
        if (seen_second.reason != reason)
          hand_fail($sformatf(
                    "own frame %04h back on %0d: %s, expected %s",
                    own_seq - 16'd1,
                    second.port,
                    seen_second.reason.name(),
                    reason.name()
                    ));
      end
    endcase
  endtask

  // Search frame pairs that reach distances not yet covered and send them
  task sweep(relation_e relation, ref bit [15:0] seq);
    int ports_first[$];
    int ports_second[$];
    int lengths[3] = '{20, 26, 64};
    ports_first  = relation == OWN_RETURN ? '{PORT_I} : '{PORT_A, PORT_B};
    ports_second = '{PORT_A, PORT_B};
    for (int phase = 0; phase < SLOT_PERIOD; phase++) begin
      foreach (ports_first[i]) begin
        foreach (ports_second[j]) begin
          foreach (lengths[a]) begin
            foreach (lengths[b]) begin
              for (int offset = -30; offset <= 50; offset++) begin
                placement_t first;
                placement_t second;
                longint base = beat_for_slot(KIND_A_HEAD, env.cycle() + 60) + phase;
                first  = '{port: ports_first[i], length: lengths[a], start: base};
                second = '{port: ports_second[j], length: lengths[b], start: base + offset};
                if (relation == OWN_RETURN && offset <= 0) continue;
                if (!feasible(first, second)) continue;
                if (offset < 0 && first.port == second.port) continue;
                if (score(first, second, relation, 1'b0) == 0) continue;
                void'(score(first, second, relation, 1'b1));
                send_pair(first, second, relation, seq);
                seq++;
              end
            end
          end
        end
      end
    end
  endtask

  function void report_coverage(string mode_name);
    string relation_names[3] = '{"same key", "same bucket", "own return"};
    for (int r = 0; r < 3; r++) begin
      string line = "";
      relation_e relation = relation_e'(r);
      if (prp_mode && relation == OWN_RETURN) continue;
      for (int distance = 1; distance <= 6; distance++) begin
        int pairs = covered.exists(
            relation
        ) && covered[relation].exists(
            distance
        ) ? covered[relation][distance].num() : 0;
        line = {line, $sformatf(" %0d:%0d", distance, pairs)};
        // Ring end tokens of PRP never meet 2 to 4 slots apart, and an own entry is
        // followed 1 slot later by the maintenance slot and 6 slots later by the next I token
        if (pairs == 0 && !(prp_mode && distance inside {[2 : 4]}) &&
            !(relation == OWN_RETURN && distance inside {1, 6}))
          error($sformatf(
                "%s %s: no token pair %0d slots apart", mode_name, relation_names[r], distance));
      end
      progress($sformatf("%s %s, kind pairs by slot distance:%s", mode_name, relation_names[r], line
               ));
    end
  endfunction

  task body();
    bit [15:0] seq = 16'h0800;
    bit [31:0] data;

    // HSR with cut-through: heads, ends and own entries
    env.configure(1'b0, 1'b1);
    env.host.read(REG_SEQ_COUNTER, data);
    own_seq  = data[15:0];
    prp_mode = 1'b0;
    sweep(SAME_KEY, seq);
    sweep(SAME_BUCKET, seq);
    sweep(OWN_RETURN, seq);
    settle($sformatf("HSR: %0d frame pairs sent", combos_sent));
    report_coverage("HSR");
    env.check_table(48);

    // PRP: end tokens only
    covered.delete();
    prp_mode = 1'b1;
    env.configure(1'b1, 1'b1);
    sweep(SAME_KEY, seq);
    sweep(SAME_BUCKET, seq);
    settle($sformatf("PRP: %0d frame pairs sent", combos_sent));
    report_coverage("PRP");
    env.check_table(48);
  endtask
endclass
