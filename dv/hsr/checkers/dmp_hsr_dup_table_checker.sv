// Duplicate table checker

module dmp_hsr_dup_table_checker
  import dmp_hsr_pkg::*;
#(
    parameter  int unsigned BUCKETS   = NUM_BUCKETS,
    localparam int unsigned ADDRESS_W = $clog2(BUCKETS)
) (
    input logic                            clk,
    input logic                            rst_n,
    input dmp_hsr_token_t                  sched_table_token_s0,
    input logic                            table_units_ready,
    input logic                            table_regs_flush_busy,
    input logic                            table_regs_read_valid,
    input dmp_hsr_result_t                 table_verdict_result_s3,
    input logic                            init_active,
    input logic                            clear_write,
    input logic            [ADDRESS_W-1:0] clear_address,
    input logic                            table_read_s0,
    input logic                            write_s3,
    input logic            [ADDRESS_W-1:0] write_address_s3,
    input logic                            ram_enable,
    input logic                            ram_write,
    input logic                            valid_s2,
    input logic            [ADDRESS_W-1:0] address_s2,
    input logic                            forward_s2,
    input logic                            table_open_s2,
    input dmp_hsr_bucket_t                 bucket_view_s2,
    input logic            [ NUM_WAYS-1:0] way_match_s2,
    input logic            [ NUM_WAYS-1:0] way_free_s2,
    input logic            [ NUM_WAYS-1:0] way_expired_s2,
    input logic                            bucket_write_s2,
    input dmp_hsr_bucket_t                 bucket_next_s2,
    input logic                            host_read_s2,
    input logic                            sweep_step_s0,
    input logic            [ADDRESS_W-1:0] sweep_address,
    input dmp_hsr_token_t                  token_s2,
    input logic            [    TAG_W-1:0] key_tag_s2,
    input logic            [    SEQ_W-1:0] key_seq_s2,
    input logic            [ FORGET_W-1:0] forget_time,
    input logic            [    AGE_W-1:0] stamp_now,
    input logic                            expiry_wrap_q,
    input dmp_hsr_result_t                 result_s2,
    input logic                            lookup_active,
    input logic                            hit,
    input logic            [ NUM_WAYS-1:0] hit_onehot,
    input logic            [ NUM_WAYS-1:0] victim_onehot,
    input logic                            takeback_active,
    input logic                            end_hsr_good,
    input logic                            end_hsr_bad,
    input logic                            head_active,
    input logic                            head_decided_s2,
    input logic                            head_was_decided,
    input logic                            end_forward,
    input logic                            sweep_active,
    input logic                            seq_take_s2,
    input logic                            seq_load_s2,
    input logic                            seq_write_pending_q
);

  // The sweeper visits every bucket within this many maintenance slots
  localparam int unsigned VISIT_BOUND = 2 * BUCKETS;

  dmp_hsr_bucket_t                shadow_q           [BUCKETS];
  logic            [ BUCKETS-1:0] shadow_known_q;
  logic                           slot_odd_q;
  logic            [NUM_WAYS-1:0] way_live_s2;
  logic                           next_free_zero_s2;
  logic                           maint_token;
  logic                           maint_read_q;
  int unsigned                    maint_count_q;
  int unsigned                    visit_count_q      [BUCKETS];
  logic            [ BUCKETS-1:0] visited_q;
  int unsigned                    visit_gap;
  logic                           view_keys_apart_s2;
  logic                           next_keys_apart_s2;

  // Check that no two used ways of a bucket hold one tag
  function automatic logic keys_apart(input dmp_hsr_bucket_t bucket);
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int other = way + 1; other < NUM_WAYS; other++) begin
        if (bucket[way].flags != '0 && bucket[other].flags != '0
            && bucket[way].tag == bucket[other].tag)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Track the slot phase from ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_odd_q <= 1'b0;
    end else if (table_units_ready) begin
      slot_odd_q <= !slot_odd_q;
    end
  end

  // Apply each decision to the shadow table as if it acted alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known_q <= '0;
    end else if (clear_write) begin
      shadow_known_q[clear_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && bucket_write_s2) shadow_q[address_s2] <= bucket_next_s2;
    if (clear_write) shadow_q[clear_address] <= '0;
  end

  assign way_live_s2 = way_match_s2 & ~way_free_s2 & ~way_expired_s2;
  assign view_keys_apart_s2 = keys_apart(bucket_view_s2);
  assign next_keys_apart_s2 = keys_apart(bucket_next_s2);

  // Count maintenance slots and note the slot of each sweep visit
  assign maint_token = sched_table_token_s0.valid && sched_table_token_s0.kind == KIND_MAINT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_read_q  <= 1'b0;
      maint_count_q <= 0;
      visited_q     <= '0;
    end else if (maint_token) begin
      maint_read_q  <= sched_table_token_s0.host_read;
      maint_count_q <= maint_count_q + 1;
      if (sweep_step_s0) visited_q[sweep_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_step_s0) visit_count_q[sweep_address] <= maint_count_q;
  end

  assign visit_gap = visited_q[sweep_address] ? maint_count_q - visit_count_q[sweep_address]
      : maint_count_q + 1;

  always_comb begin
    next_free_zero_s2 = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (bucket_next_s2[way].flags == '0 && bucket_next_s2[way] != '0) next_free_zero_s2 = 1'b0;
    end
  end

  // No token before ready, and tokens only on even slot cycles
  a_no_token_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !table_units_ready |-> !sched_table_token_s0.valid);

  a_token_even :
  assert property (@(posedge clk) disable iff (!rst_n) sched_table_token_s0.valid |-> !slot_odd_q);

  // The sweeper takes at least every second maintenance slot, so it visits every bucket
  // within two slots per bucket
  a_sweep_every_second_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_token && sched_table_token_s0.host_read |-> !maint_read_q);

  a_bucket_visit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_step_s0 |-> visit_gap <= VISIT_BOUND);

  // One RAM access per cycle, reads even and write-backs odd
  a_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) table_read_s0 |-> !write_s3 && !clear_write);

  a_read_even :
  assert property (@(posedge clk) disable iff (!rst_n) table_read_s0 |-> !slot_odd_q);

  a_write_odd :
  assert property (@(posedge clk) disable iff (!rst_n) write_s3 |-> slot_odd_q);

  a_write_outside_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_s3 |-> !init_active && (!clear_write || table_regs_flush_busy));

  a_port_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_enable == (clear_write || write_s3 || table_read_s0)
      && ram_write == (clear_write || write_s3));

  // Every decision sees the bucket that the earlier tokens left
  a_forward_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && table_open_s2 && shadow_known_q[address_s2]
      |-> bucket_view_s2 == shadow_q[address_s2]);

  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && forward_s2 |-> $past(
      write_s3
  ) && $past(
      write_address_s3
  ) == address_s2 && $past(
      valid_s2 && bucket_write_s2, 2
  ));

  // At most one entry per key, live or expired, so that no change of FORGET_TIME and no
  // stamp wrap can give a key two live entries. Free entries are written as zero.
  a_one_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && table_open_s2 |-> $onehot0(
      way_live_s2
  ));

  a_one_entry_per_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && table_open_s2 |-> view_keys_apart_s2);

  a_write_one_entry_per_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && bucket_write_s2 |-> next_keys_apart_s2);

  a_free_entry_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && bucket_write_s2 |-> next_free_zero_s2);

  // Initialization and flush own the RAM alone
  a_init_flush_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_active && table_regs_flush_busy));

  a_init_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !table_units_ready);

  a_flush_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_regs_flush_busy && valid_s2 |-> !bucket_write_s2);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) table_units_ready |-> &shadow_known_q);

  // One result per token and one read answer per host read
  a_result_follows :
  assert property (@(posedge clk) disable iff (!rst_n) table_verdict_result_s3.valid |-> $past(
      valid_s2
  ));

  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) table_regs_read_valid == $past(
      host_read_s2
  ));

  // Cover points of the decision stage
  localparam int unsigned HISTORY = 5;

  typedef enum int {
    LOOKUP_HIT,
    LOOKUP_INSERT_FREE,
    LOOKUP_INSERT_EXPIRED,
    LOOKUP_INSERT_EVICT
  } lookup_e;

  typedef enum int {
    TAKE_BACK_FREE,
    TAKE_BACK_FLAGS,
    TAKE_BACK_OTHER_WAY,
    TAKE_BACK_NO_ENTRY
  } take_back_e;

  logic                                          decided_s2;
  lookup_e                                       lookup_outcome;
  logic          [  NUM_WAYS-1:0]                way_used_expired_s2;
  logic          [  NUM_WAYS-1:0]                way_hit_expired_s2;
  int unsigned                                   expired_count;
  int unsigned                                   unique_count;
  logic          [     AGE_W-1:0]                hit_age;
  logic          [     AGE_W-1:0]                match_age;
  logic          [     AGE_W-1:0]                match_difference;
  logic                                          match_used;
  logic                                          ring_end_s2;
  logic                                          port_b_s2;
  int unsigned                                   duplicate_code;
  int unsigned                                   event_code;
  logic                                          take_back_counted;
  take_back_e                                    take_back_outcome;
  logic                                          end_decides_forward;
  int unsigned                                   end_code;
  logic                                          adjacent;
  int unsigned                                   adjacent_code;
  logic                                          same_period_write;
  logic                                          read_then_token;
  logic          [     AGE_W-1:0]                stamp_last_q;
  logic                                          stamp_wrapped;
  logic                                          writeback_dropped;
  logic          [           1:0]                head_way_index;
  logic                                          forwards_without_delivery;
  int unsigned                                   cycle_q;

  // Last decisions, newest first, and the way each head token took
  logic          [   HISTORY-1:0]                history_valid_q;
  logic          [   HISTORY-1:0]                history_write_q;
  logic          [   HISTORY-1:0]                history_read_q;
  int unsigned                                   history_cycle_q           [HISTORY];
  dmp_hsr_kind_e [   HISTORY-1:0]                history_kind_q;
  logic          [   HISTORY-1:0][    TAG_W-1:0] history_tag_q;
  logic          [   HISTORY-1:0][ADDRESS_W-1:0] history_address_q;
  logic          [2*NUM_RING-1:0][ NUM_WAYS-1:0] head_way_q;

  assign decided_s2 = valid_s2 && token_s2.valid;
  assign port_b_s2 = token_s2.kind == KIND_B_HEAD || token_s2.kind == KIND_B_END;
  assign ring_end_s2 = token_s2.kind == KIND_A_END || token_s2.kind == KIND_B_END;
  assign head_way_index = {port_b_s2, token_s2.desc.frame_parity};

  // Classify the lookup, the sweep and the expiry of the matching way
  always_comb begin
    way_used_expired_s2 = way_expired_s2 & ~way_free_s2;
    way_hit_expired_s2  = way_match_s2 & way_used_expired_s2;
    if (hit) lookup_outcome = LOOKUP_HIT;
    else if (|way_hit_expired_s2) lookup_outcome = LOOKUP_INSERT_EXPIRED;
    else if (|way_free_s2) lookup_outcome = LOOKUP_INSERT_FREE;
    else if (|way_used_expired_s2) lookup_outcome = LOOKUP_INSERT_EXPIRED;
    else lookup_outcome = LOOKUP_INSERT_EVICT;

    expired_count = 0;
    unique_count = 32'(result_s2.events.unique_a) + 32'(result_s2.events.unique_b);
    hit_age = '0;
    match_age = '0;
    match_used = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      expired_count += 32'(way_used_expired_s2[way]);
      if (hit_onehot[way]) hit_age = bucket_view_s2[way].age;
      if (way_match_s2[way] && !way_free_s2[way]) begin
        match_age  = bucket_view_s2[way].age;
        match_used = 1'b1;
      end
    end
    match_difference = stamp_now - match_age;
  end

  // Duplicates by port, mode and cut-through, and the counted events by port
  always_comb begin
    duplicate_code = 0;
    if (token_s2.kind == KIND_B_HEAD || token_s2.kind == KIND_B_END) duplicate_code = 1;
    if (ring_end_s2) duplicate_code += 2;
    if (ring_end_s2 && token_s2.desc.frame_config.mode == MODE_PRP) duplicate_code += 4;
    else if (ring_end_s2 && !token_s2.desc.frame_config.cut_through) duplicate_code += 8;

    event_code = 0;
    if (result_s2.events.multi) event_code = 1;
    else if (result_s2.events.duplicate) event_code = 2;
    else if (result_s2.events.wrong_lan) event_code = 3;
    else if (result_s2.events.own_rx) event_code = 4;
    event_code = event_code * 2 + 32'(token_s2.kind == KIND_B_END);
  end

  // Take-backs against the way of the head token
  always_comb begin
    take_back_counted = takeback_active || (end_hsr_bad && head_was_decided);
    take_back_outcome = TAKE_BACK_NO_ENTRY;
    if (takeback_active) begin
      take_back_outcome = TAKE_BACK_FLAGS;
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (hit_onehot[way] && bucket_next_s2[way] == '0) take_back_outcome = TAKE_BACK_FREE;
      end
      if (hit_onehot != head_way_q[head_way_index]) take_back_outcome = TAKE_BACK_OTHER_WAY;
    end
  end

  // Good HSR end tokens that make the forward decision or miss the head token's entry
  always_comb begin
    end_decides_forward = end_hsr_good && !head_was_decided && end_forward;
    end_code = 0;
    if (end_hsr_good && head_was_decided && !hit) begin
      end_code = 1;
    end else if (end_decides_forward && !token_s2.desc.frame_config.cut_through) begin
      end_code = 2;
    end else if (end_decides_forward && token_s2.head_done && !head_decided_s2) begin
      end_code = 3;
    end else if (end_decides_forward && !token_s2.head_done) begin
      end_code = 4;
    end
    forwards_without_delivery = result_s2.valid && ring_end_s2
        && (result_s2.dest.to_a || result_s2.dest.to_b) && !result_s2.dest.to_i;
  end

  // Tokens of one key in adjacent slots, and host reads next to tokens of their bucket
  always_comb begin
    adjacent = decided_s2 && history_valid_q[0] && history_cycle_q[0] + 2 == cycle_q
        && !history_read_q[0] && token_s2.kind != KIND_MAINT && history_tag_q[0] == key_tag_s2
        && history_address_q[0] == address_s2;
    adjacent_code = 32'(history_kind_q[0]) * 8 + 32'(token_s2.kind);
    same_period_write = 1'b0;
    for (int index = 0; index < HISTORY; index++) begin
      if (history_valid_q[index] && history_write_q[index]
          && history_cycle_q[index] + SLOT_PERIOD > cycle_q
          && history_address_q[index] == address_s2)
        same_period_write = 1'b1;
    end
    read_then_token = decided_s2 && token_s2.kind != KIND_MAINT && history_valid_q[0]
        && history_cycle_q[0] + 2 == cycle_q && history_read_q[0]
        && history_address_q[0] == address_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
      history_write_q <= '0;
      history_read_q  <= '0;
      head_way_q      <= '0;
    end else if (decided_s2) begin
      history_valid_q <= {history_valid_q[HISTORY-2:0], 1'b1};
      history_write_q <= {history_write_q[HISTORY-2:0], bucket_write_s2};
      history_read_q  <= {history_read_q[HISTORY-2:0], host_read_s2};
      if (head_active) head_way_q[head_way_index] <= hit ? hit_onehot : victim_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (decided_s2) begin
      history_cycle_q[0] <= cycle_q;
      for (int index = 1; index < HISTORY; index++)
      history_cycle_q[index] <= history_cycle_q[index-1];
      history_kind_q    <= {history_kind_q[HISTORY-2:0], token_s2.kind};
      history_tag_q     <= {history_tag_q[HISTORY-2:0], key_tag_s2};
      history_address_q <= {history_address_q[HISTORY-2:0], address_s2};
    end
  end

  // Watch the age stamp roll over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_last_q <= '0;
    end else begin
      stamp_last_q <= stamp_now;
    end
  end

  assign stamp_wrapped = stamp_last_q == '1 && stamp_now == '0;
  assign writeback_dropped = write_s3 && clear_write && table_regs_flush_busy;

  covergroup hsr_lookup_cg @(posedge clk);
    option.per_instance = 1;
    outcome_cp: coverpoint lookup_outcome iff (rst_n && lookup_active) {
      bins hit = {LOOKUP_HIT};
      bins insert_free = {LOOKUP_INSERT_FREE};
      bins insert_expired = {LOOKUP_INSERT_EXPIRED};
      bins insert_evict = {LOOKUP_INSERT_EVICT};
    }
    kind_cp: coverpoint token_s2.kind iff (rst_n && lookup_active) {
      bins a_head = {KIND_A_HEAD};
      bins b_head = {KIND_B_HEAD};
      bins a_end = {KIND_A_END};
      bins b_end = {KIND_B_END};
      bins i_end = {KIND_I_END};
    }
    mode_cp: coverpoint token_s2.desc.frame_config.mode iff (rst_n && lookup_active) {
      bins hsr = {MODE_HSR}; bins prp = {MODE_PRP};
    }
    outcome_by_kind: cross outcome_cp, kind_cp;
    outcome_by_mode: cross outcome_cp, mode_cp;
    evict_cp: coverpoint {
      result_s2.events.live_evict, unique_count != 0
    } iff (rst_n && lookup_active && lookup_outcome == LOOKUP_INSERT_EVICT) {
      bins complete = {2'b00}; bins live_waiting = {2'b10}; bins live_one_lan = {2'b11};
    }
    expired_reuse_cp: coverpoint unique_count != 0
        iff (rst_n && lookup_active && lookup_outcome == LOOKUP_INSERT_EXPIRED) {
      bins uncounted = {1'b0}; bins one_lan = {1'b1};
    }
    duplicate_cp: coverpoint duplicate_code
        iff (rst_n && result_s2.valid && result_s2.reason == REASON_DUPLICATE) {
      bins head_a = {0};
      bins head_b = {1};
      bins end_a_hsr = {2};
      bins end_b_hsr = {3};
      bins end_a_prp = {6};
      bins end_b_prp = {7};
      bins end_a_hsr_no_cut_through = {10};
      bins end_b_hsr_no_cut_through = {11};
    }
    event_cp: coverpoint event_code iff (rst_n && result_s2.valid && ring_end_s2) {
      bins multi_a = {2};
      bins multi_b = {3};
      bins duplicate_a = {4};
      bins duplicate_b = {5};
      bins wrong_lan_a = {6};
      bins wrong_lan_b = {7};
      bins own_a = {8};
      bins own_b = {9};
    }
    take_back_cp: coverpoint take_back_outcome iff (rst_n && take_back_counted) {
      bins entry_free = {TAKE_BACK_FREE};
      bins flags_only = {TAKE_BACK_FLAGS};
      bins other_way = {TAKE_BACK_OTHER_WAY};
      bins no_entry = {TAKE_BACK_NO_ENTRY};
    }
    end_token_cp: coverpoint end_code iff (rst_n && decided_s2) {
      bins misses_head_entry = {1};
      bins forwards_without_cut_through = {2};
      bins forwards_after_disabled_head = {3};
      bins forwards_without_head = {4};
    }
    no_delivery_cp: coverpoint forwards_without_delivery iff (rst_n) {
      bins forwards_without_delivery = {1'b1};
    }
    adjacent_cp: coverpoint adjacent_code iff (rst_n && adjacent) {
      bins a_head_b_head = {8 * KIND_A_HEAD + KIND_B_HEAD};
      bins b_head_a_end = {8 * KIND_B_HEAD + KIND_A_END};
      bins a_end_b_end = {8 * KIND_A_END + KIND_B_END};
    }
    forward_cp: coverpoint token_s2.kind iff (rst_n && decided_s2 && forward_s2) {
      bins a_head = {KIND_A_HEAD};
      bins b_head = {KIND_B_HEAD};
      bins a_end = {KIND_A_END};
      bins b_end = {KIND_B_END};
      bins i_end = {KIND_I_END};
      bins maintenance = {KIND_MAINT};
    }
  endgroup

  covergroup hsr_maintenance_cg @(posedge clk);
    option.per_instance = 1;
    sweep_freed_cp: coverpoint expired_count iff (rst_n && sweep_active) {
      bins none = {0}; bins one = {1}; bins several = {[2 : NUM_WAYS - 1]}; bins all = {NUM_WAYS};
    }
    sweep_unique_cp: coverpoint unique_count iff (rst_n && sweep_active) {
      bins one = {1}; bins several = {[2 : NUM_WAYS - 1]}; bins full_bucket = {NUM_WAYS};
    }
    host_read_cp: coverpoint {
      forward_s2, same_period_write, table_open_s2
    } iff (rst_n && host_read_s2) {
      bins plain = {3'b001};
      bins after_write_in_period = {3'b011};
      bins after_write_back = {3'b111};
      bins during_flush = {3'b000, 3'b010, 3'b100, 3'b110};
    }
    read_then_token_cp: coverpoint read_then_token iff (rst_n) {bins same_bucket = {1'b1};}
    flush_cp: coverpoint {
      writeback_dropped, decided_s2 && !table_open_s2
    } iff (rst_n && table_regs_flush_busy) {
      bins token_disabled = {2'b01}; bins write_back_dropped = {2'b10, 2'b11};
    }
    expiry_cp: coverpoint {
      match_difference == AGE_W'(forget_time), match_difference == AGE_W'(forget_time) - 1'b1
    } iff (rst_n && lookup_active && match_used && forget_time != '0) {
      bins expired_at_limit = {2'b10}; bins live_below_limit = {2'b01};
    }
    expired_match_cp: coverpoint |way_hit_expired_s2 iff (rst_n && lookup_active) {
      bins copy_after_expiry = {1'b1};
    }
    forget_zero_cp: coverpoint forget_time == '0 iff (rst_n && lookup_active) {
      bins every_entry_expired = {1'b1};
    }
    stamp_wrap_cp: coverpoint stamp_wrapped iff (rst_n) {bins wrapped = {1'b1};}
    expiry_window_cp: coverpoint expiry_wrap_q iff (rst_n && lookup_active && forget_time != '0) {
      bins limit_above_stamp = {1'b0}; bins limit_below_stamp = {1'b1};
    }
    hit_across_wrap_cp: coverpoint hit_age > stamp_now
        iff (rst_n && lookup_active && lookup_outcome == LOOKUP_HIT) {
      bins stamped_before_wrap = {1'b1};
    }
    seq_cp: coverpoint {
      seq_take_s2 && key_seq_s2 == '1, seq_load_s2 && seq_write_pending_q
    } iff (rst_n) {
      bins counter_wraps = {2'b10}; bins written_value_loaded = {2'b01};
    }
  endgroup

  hsr_lookup_cg      lookup_coverage = new();
  hsr_maintenance_cg maintenance_coverage = new();

endmodule

bind dmp_hsr_dup_table dmp_hsr_dup_table_checker #(
    .BUCKETS(BUCKETS)
) u_dup_table_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sched_table_token_s0   (sched_table_token_s0),
    .table_units_ready      (table_units_ready),
    .table_regs_flush_busy  (table_regs_flush_busy),
    .table_regs_read_valid  (table_regs_read_valid),
    .table_verdict_result_s3(table_verdict_result_s3),
    .init_active            (u_control.init_active_q),
    .clear_write            (clear_write),
    .clear_address          (clear_address),
    .table_read_s0          (table_read_s0),
    .write_s3               (write_s3),
    .write_address_s3       (write_address_s3),
    .ram_enable             (ram_enable),
    .ram_write              (ram_write),
    .valid_s2               (valid_s2),
    .address_s2             (stage_s2.address),
    .forward_s2             (forward_s2),
    .table_open_s2          (table_open_s2),
    .bucket_view_s2         (bucket_view_s2),
    .way_match_s2           (way_match_s2),
    .way_free_s2            (way_free_s2),
    .way_expired_s2         (way_expired_s2),
    .bucket_write_s2        (bucket_write_s2),
    .bucket_next_s2         (bucket_next_s2),
    .host_read_s2           (host_read_s2),
    .sweep_step_s0          (sweep_step_s0),
    .sweep_address          (sweep_address),
    .token_s2               (stage_s2.token),
    .key_tag_s2             (stage_s2.key_tag),
    .key_seq_s2             (stage_s2.key_seq),
    .forget_time            (regs_units_config.forget_time),
    .stamp_now              (stamp_now),
    .expiry_wrap_q          (expiry_wrap_q),
    .result_s2              (result_s2),
    .lookup_active          (u_decide.lookup_active),
    .hit                    (u_decide.hit),
    .hit_onehot             (u_decide.hit_onehot),
    .victim_onehot          (u_decide.victim_onehot),
    .takeback_active        (u_decide.takeback_active),
    .end_hsr_good           (u_decide.end_hsr_good),
    .end_hsr_bad            (u_decide.end_hsr_bad),
    .head_active            (u_decide.head_active),
    .head_decided_s2        (head_decided_s2),
    .head_was_decided       (u_decide.head_was_decided),
    .end_forward            (u_decide.end_forward),
    .sweep_active           (u_decide.sweep_active),
    .seq_take_s2            (seq_take_s2),
    .seq_load_s2            (seq_load_s2),
    .seq_write_pending_q    (seq_write_pending_q)
);
