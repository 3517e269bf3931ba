// Duplicate table decision

module dmp_hsr_table_decide
  import dmp_hsr_pkg::*;
(
    // Token in its decision cycle
    input dmp_hsr_token_t             token_s2,
    input logic                       table_open_s2,
    input logic           [TAG_W-1:0] key_tag_s2,
    input logic           [SEQ_W-1:0] key_seq_s2,
    input logic                       untagged_deliver,
    input logic           [AGE_W-1:0] stamp_now_s2,

    // Bucket as the earlier tokens left it
    input dmp_hsr_bucket_t                              bucket_view_s2,
    input logic            [NUM_WAYS-1:0]               way_match_s2,
    input logic            [NUM_WAYS-1:0]               way_free_s2,
    input logic            [NUM_WAYS-1:0]               way_expired_s2,
    input logic            [NUM_WAYS-1:0][NUM_WAYS-1:0] way_order_s2,

    // Outcome of the head token of this frame
    input logic head_decided_s2,
    input logic head_set_seen_s2,
    input logic head_set_sent_s2,

    // Decision
    output dmp_hsr_bucket_t bucket_next_s2,
    output logic            bucket_write_s2,
    output logic            host_read_s2,
    output logic            seq_take_s2,
    output logic            seq_load_s2,
    output dmp_hsr_result_t result_s2,
    output logic            outcome_write_s2,
    output logic            outcome_decided_s2,
    output logic            outcome_set_seen_s2,
    output logic            outcome_set_sent_s2
);

  dmp_hsr_end_desc_t                       desc;
  dmp_hsr_frame_config_t                   frame_config;

  // Token class
  logic                                    kind_head;
  logic                                    kind_ring_end;
  logic                                    kind_i_end;
  logic                                    kind_maint;
  logic                                    port_b;
  logic                                    enabled;
  logic                                    mode_hsr;
  logic                                    mac_error;
  logic                                    link_local;
  logic                                    own_seq_valid;
  logic                  [      SEQ_W-1:0] own_seq;

  // Flag masks of this port
  dmp_hsr_flags_t                          seen_mask;
  dmp_hsr_flags_t                          sent_mask;
  dmp_hsr_flags_t                          delivered_mask;
  dmp_hsr_flags_t                          own_insert_mask;

  // Lookup
  logic                  [   NUM_WAYS-1:0] way_live;
  logic                  [   NUM_WAYS-1:0] way_hit;
  logic                  [   NUM_WAYS-1:0] hit_onehot;
  logic                                    hit;
  dmp_hsr_flags_t                          hit_flags;
  logic                                    hit_seen;
  logic                                    hit_sent;
  logic                                    hit_delivered;
  logic                                    hit_own;

  // Way choice on a miss
  logic                  [   NUM_WAYS-1:0] way_used_expired;
  logic                  [   NUM_WAYS-1:0] way_key_expired;
  logic                                    key_expired;
  logic                  [   NUM_WAYS-1:0] way_spare;
  logic                  [   NUM_WAYS-1:0] way_oldest;
  logic                  [   NUM_WAYS-1:0] victim_onehot;
  logic                                    victim_by_age;
  dmp_hsr_flags_t                          victim_flags;

  // Decision of each token kind
  logic                                    head_active;
  logic                                    head_forward;
  logic                                    end_hsr_good;
  logic                                    end_hsr_bad;
  logic                                    end_prp_good;
  logic                                    end_i_insert;
  logic                                    end_i_add;
  logic                                    head_was_decided;
  logic                                    end_own;
  logic                                    end_forward;
  logic                                    end_deliver;
  logic                                    end_seen_before;
  logic                                    sweep_active;
  logic                                    lookup_active;
  logic                                    takeback_active;
  dmp_hsr_flags_t                          takeback_mask;
  dmp_hsr_flags_t                          hit_set_mask;
  dmp_hsr_flags_t                          insert_mask;
  logic                                    victim_leaves;
  logic                                    victim_waiting;

  // Sweep
  logic                  [   NUM_WAYS-1:0] sweep_unique_a;
  logic                  [   NUM_WAYS-1:0] sweep_unique_b;
  logic                  [   NUM_WAYS-1:0] sweep_free;
  logic                  [WAY_COUNT_W-1:0] sweep_count_a;
  logic                  [WAY_COUNT_W-1:0] sweep_count_b;

  // Fields that the decision does not need
  logic                                    unused_inputs;

  function automatic logic [NUM_WAYS-1:0] lowest_way(input logic [NUM_WAYS-1:0] ways);
    return ways & (~ways + NUM_WAYS'(1));
  endfunction

  function automatic logic [WAY_COUNT_W-1:0] count_ways(input logic [NUM_WAYS-1:0] ways);
    logic [WAY_COUNT_W-1:0] count;
    count = '0;
    for (int way = 0; way < NUM_WAYS; way++) count = count + WAY_COUNT_W'(ways[way]);
    return count;
  endfunction

  function automatic dmp_hsr_flags_t flags_of(input dmp_hsr_bucket_t bucket,
                                              input logic [NUM_WAYS-1:0] onehot);
    dmp_hsr_flags_t flags;
    flags = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (onehot[way]) flags = flags | bucket[way].flags;
    end
    return flags;
  endfunction

  assign desc          = token_s2.desc;
  assign frame_config  = desc.frame_config;

  // Classify the token
  assign kind_head     = token_s2.kind == KIND_A_HEAD || token_s2.kind == KIND_B_HEAD;
  assign kind_ring_end = token_s2.kind == KIND_A_END || token_s2.kind == KIND_B_END;
  assign kind_i_end    = token_s2.kind == KIND_I_END;
  assign kind_maint    = token_s2.kind == KIND_MAINT;
  assign port_b        = token_s2.kind == KIND_B_HEAD || token_s2.kind == KIND_B_END;
  assign enabled       = token_s2.valid && frame_config.enable && table_open_s2;
  assign mode_hsr      = frame_config.mode == MODE_HSR;
  assign mac_error     = desc.mac_error;
  assign link_local    = desc.da_class == DA_LINK_LOCAL;
  assign own_seq_valid = mode_hsr ? desc.hsr_tagged : desc.trailer_good;
  assign own_seq       = own_seq_valid ? desc.seq : '0;

  // Build the flag masks of the receiving port
  always_comb begin
    seen_mask                 = '0;
    sent_mask                 = '0;
    delivered_mask            = '0;
    own_insert_mask           = '0;
    seen_mask.seen_a          = !port_b;
    seen_mask.seen_b          = port_b;
    sent_mask.sent_a          = port_b;
    sent_mask.sent_b          = !port_b;
    delivered_mask.delivered  = 1'b1;
    own_insert_mask.sent_a    = 1'b1;
    own_insert_mask.sent_b    = 1'b1;
    own_insert_mask.delivered = 1'b1;
    own_insert_mask.own       = 1'b1;
  end

  // Find the live entry of the key
  assign way_live      = ~way_free_s2 & ~way_expired_s2;
  assign way_hit       = way_match_s2 & way_live;
  assign hit_onehot    = lowest_way(way_hit);
  assign hit           = |way_hit;
  assign hit_flags     = flags_of(bucket_view_s2, hit_onehot);
  assign hit_seen      = |(hit_flags & seen_mask);
  assign hit_sent      = |(hit_flags & sent_mask);
  assign hit_delivered = hit_flags.delivered;
  assign hit_own       = hit_flags.own;

  // Pick the oldest stamp, the lowest way on a tie
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      way_oldest[way] = 1'b1;
      for (int other = 0; other < NUM_WAYS; other++) begin
        if (other < way && way_order_s2[other][way]) way_oldest[way] = 1'b0;
        if (other >= way && !way_order_s2[way][other]) way_oldest[way] = 1'b0;
      end
    end
  end

  // Pick a free way, else an expired one, else the oldest
  assign way_used_expired = way_expired_s2 & ~way_free_s2;
  always_comb begin
    if (|way_free_s2) begin
      way_spare = lowest_way(way_free_s2);
    end else if (|way_used_expired) begin
      way_spare = lowest_way(way_used_expired);
    end else begin
      way_spare = way_oldest;
    end
  end

  // Reuse the expired entry of the key, so that a later FORGET_TIME raise or stamp wrap cannot
  // revive it beside the new one. Every insert does this, so no bucket holds two entries of a
  // key and at most one way can match here.
  assign way_key_expired = way_match_s2 & way_used_expired;
  assign key_expired = |way_key_expired;
  assign victim_onehot = key_expired ? way_key_expired : way_spare;

  assign victim_by_age = ~|way_free_s2 && ~|way_used_expired;
  assign victim_flags = flags_of(bucket_view_s2, victim_onehot);

  // Head token of a cut-through HSR frame
  assign head_active = enabled && kind_head && mode_hsr && frame_config.cut_through
      && !token_s2.frame_ended;
  assign head_forward = !hit || (!hit_own && !hit_sent);

  // End token of a ring port
  assign end_hsr_good = enabled && kind_ring_end && mode_hsr && !mac_error && desc.hsr_tagged
      && desc.tag_good;
  assign end_hsr_bad = enabled && kind_ring_end && mode_hsr
      && (mac_error || (desc.hsr_tagged && !desc.tag_good));
  assign end_prp_good = enabled && kind_ring_end && !mode_hsr && !mac_error && desc.trailer_good;
  assign head_was_decided = token_s2.head_done && head_decided_s2;
  assign end_own = hit && hit_own;
  assign end_forward = !end_own && !head_was_decided && (!hit || !hit_sent);
  assign end_deliver = !hit || (!end_own && !hit_delivered);
  // Judge seen-before from the head token's lookup when it decided, because the entry that it
  // saw can have expired or been replaced by the end token
  assign end_seen_before = head_was_decided ? !head_set_seen_s2 : hit && hit_seen;

  // End token of the interlink
  assign end_i_add = enabled && kind_i_end && !mac_error && !link_local
      && !(mode_hsr && desc.hsr_tagged);
  assign end_i_insert = end_i_add && mode_hsr;

  // Maintenance token
  assign host_read_s2 = token_s2.valid && kind_maint && token_s2.host_read;
  assign sweep_active = token_s2.valid && kind_maint && !token_s2.host_read && table_open_s2;

  // Flags set on a hit and on an insert
  always_comb begin
    hit_set_mask = '0;
    insert_mask  = '0;
    if (head_active) begin
      hit_set_mask = seen_mask | (head_forward ? sent_mask : '0);
      insert_mask  = seen_mask | sent_mask;
    end else if (end_hsr_good) begin
      if (end_own) begin
        hit_set_mask = seen_mask;
      end else begin
        hit_set_mask = seen_mask | delivered_mask | (end_forward ? sent_mask : '0);
      end
      insert_mask = seen_mask | delivered_mask | (head_was_decided ? '0 : sent_mask);
    end else if (end_prp_good) begin
      hit_set_mask = seen_mask | delivered_mask;
      insert_mask  = seen_mask | delivered_mask;
    end else if (end_i_insert) begin
      hit_set_mask = own_insert_mask;
      insert_mask  = own_insert_mask;
    end
  end

  assign lookup_active = head_active || end_hsr_good || end_prp_good || end_i_insert;

  // Take back what the head token of an errored frame set
  assign takeback_active = end_hsr_bad && head_was_decided && hit;
  assign takeback_mask = (head_set_seen_s2 ? seen_mask : '0) | (head_set_sent_s2 ? sent_mask : '0);

  // Free every expired entry and count those seen on one LAN only
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      sweep_unique_a[way] = bucket_view_s2[way].flags.seen_a && !bucket_view_s2[way].flags.seen_b;
      sweep_unique_b[way] = bucket_view_s2[way].flags.seen_b && !bucket_view_s2[way].flags.seen_a;
    end
  end

  assign sweep_free = way_used_expired;
  assign sweep_count_a = count_ways(sweep_free & sweep_unique_a);
  assign sweep_count_b = count_ways(sweep_free & sweep_unique_b);

  // Entry that an insert replaces
  assign victim_leaves = lookup_active && !hit && (key_expired || !(|way_free_s2));
  assign victim_waiting = mode_hsr ? !(victim_flags.seen_a && victim_flags.seen_b)
      : victim_flags.seen_a ^ victim_flags.seen_b;

  // Write the new bucket
  always_comb begin
    bucket_next_s2 = bucket_view_s2;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (lookup_active && hit_onehot[way]) begin
        bucket_next_s2[way].flags = bucket_view_s2[way].flags | hit_set_mask;
      end
      if (lookup_active && !hit && victim_onehot[way]) begin
        bucket_next_s2[way].tag   = key_tag_s2;
        bucket_next_s2[way].flags = insert_mask;
        bucket_next_s2[way].age   = stamp_now_s2;
      end
      if (takeback_active && hit_onehot[way]) begin
        if ((bucket_view_s2[way].flags & ~takeback_mask) == '0) begin
          bucket_next_s2[way] = '0;
        end else begin
          bucket_next_s2[way].flags = bucket_view_s2[way].flags & ~takeback_mask;
        end
      end
      if (sweep_active && sweep_free[way]) begin
        bucket_next_s2[way] = '0;
      end
    end
  end

  assign bucket_write_s2     = lookup_active || takeback_active || sweep_active;

  // Take a SeqNr from the counter, or load a host write
  assign seq_take_s2         = end_i_add;
  assign seq_load_s2         = token_s2.valid && kind_maint;

  // Keep the head outcome for the end token
  assign outcome_write_s2    = token_s2.valid && kind_head;
  assign outcome_decided_s2  = head_active;
  assign outcome_set_seen_s2 = !hit || !hit_seen;
  assign outcome_set_sent_s2 = head_forward;

  // Build the result
  always_comb begin
    result_s2           = '0;
    result_s2.valid     = token_s2.valid;
    result_s2.kind      = token_s2.kind;
    result_s2.slot_wait = token_s2.slot_wait;
    result_s2.edit      = EDIT_NONE;
    result_s2.reason    = REASON_ACCEPT;
    result_s2.seq       = own_seq;

    if (kind_head) begin
      result_s2.valid = token_s2.valid && mode_hsr && frame_config.cut_through;
      result_s2.seq   = desc.seq;
      if (!enabled) begin
        result_s2.reason = REASON_DISABLED;
      end else if (token_s2.frame_ended) begin
        result_s2.reason = REASON_FRAME_ENDED;
      end else if (hit && hit_own) begin
        result_s2.reason = REASON_OWN;
      end else if (head_forward) begin
        result_s2.forward = 1'b1;
      end else begin
        result_s2.reason = REASON_DUPLICATE;
      end
    end else if (kind_ring_end) begin
      if (!enabled) begin
        result_s2.reason = REASON_DISABLED;
      end else if (mac_error) begin
        result_s2.reason       = REASON_MAC_ERROR;
        result_s2.events.error = 1'b1;
      end else if (mode_hsr && desc.hsr_tagged && !desc.tag_good) begin
        result_s2.reason       = REASON_BAD_TAG;
        result_s2.events.error = 1'b1;
      end else if (mode_hsr && !desc.hsr_tagged) begin
        if (link_local) begin
          result_s2.dest.to_i = 1'b1;
          result_s2.reason    = REASON_LINK_LOCAL;
        end else begin
          result_s2.dest.to_i = untagged_deliver;
          result_s2.reason    = REASON_UNTAGGED;
        end
      end else if (mode_hsr) begin
        result_s2.events.rx = 1'b1;
        if (end_own) begin
          result_s2.reason        = REASON_OWN;
          result_s2.events.own_rx = 1'b1;
        end else begin
          result_s2.dest.to_i = end_deliver;
          result_s2.dest.to_a = end_forward && port_b;
          result_s2.dest.to_b = end_forward && !port_b;
          result_s2.edit = end_deliver ? EDIT_STRIP : EDIT_NONE;
          result_s2.reason = end_deliver ? REASON_ACCEPT : REASON_DUPLICATE;
          result_s2.events.multi = end_seen_before;
          result_s2.events.duplicate = !end_seen_before && hit && hit_delivered;
        end
      end else if (!desc.trailer_good) begin
        result_s2.dest.to_i = 1'b1;
        result_s2.reason    = link_local ? REASON_LINK_LOCAL : REASON_NO_TRAILER;
      end else begin
        result_s2.events.rx = 1'b1;
        result_s2.events.wrong_lan = desc.lan_id != (port_b ? LAN_ID_B : LAN_ID_A);
        result_s2.dest.to_i = end_deliver;
        result_s2.edit = end_deliver ? EDIT_STRIP : EDIT_NONE;
        result_s2.reason = end_deliver ? REASON_ACCEPT : REASON_DUPLICATE;
        result_s2.events.multi = hit && hit_seen;
        result_s2.events.duplicate = hit && hit_delivered && !hit_seen;
      end
    end else if (kind_i_end) begin
      if (!enabled) begin
        result_s2.reason = REASON_DISABLED;
      end else if (mac_error) begin
        result_s2.reason       = REASON_MAC_ERROR;
        result_s2.events.error = 1'b1;
      end else if (mode_hsr && desc.hsr_tagged) begin
        result_s2.reason       = REASON_TAGGED_IN;
        result_s2.events.error = 1'b1;
        result_s2.events.rx    = 1'b1;
      end else if (link_local) begin
        result_s2.dest.to_a = 1'b1;
        result_s2.dest.to_b = 1'b1;
        result_s2.reason    = REASON_LINK_LOCAL;
        result_s2.events.rx = 1'b1;
      end else begin
        result_s2.dest.to_a = 1'b1;
        result_s2.dest.to_b = 1'b1;
        result_s2.edit      = EDIT_ADD;
        result_s2.seq       = key_seq_s2;
        result_s2.lsdu_size = desc.lsdu_size;
        result_s2.events.rx = 1'b1;
      end
    end else begin
      result_s2.seq = '0;
      result_s2.events.unique_a = sweep_active ? sweep_count_a : '0;
      result_s2.events.unique_b = sweep_active ? sweep_count_b : '0;
    end

    // Count the entry that an insert replaces
    if (victim_leaves) begin
      result_s2.events.unique_a   = WAY_COUNT_W'(victim_flags.seen_a && !victim_flags.seen_b);
      result_s2.events.unique_b   = WAY_COUNT_W'(victim_flags.seen_b && !victim_flags.seen_a);
      result_s2.events.live_evict = victim_by_age && victim_waiting;
    end
  end

  assign unused_inputs = ^{
      token_s2.host_bucket,
      desc.sa,
      desc.bucket,
      desc.sa_hash,
      desc.path,
      desc.da_class[0],
      desc.head_sent,
      desc.frame_parity,
      victim_flags.sent_a,
      victim_flags.sent_b,
      victim_flags.delivered,
      victim_flags.own
  };

endmodule
