// State stage unit testbench

module dmp_rmw_tb;
  import dmp_pkg::*;
  import dmp_rmw_reference_pkg::*;

  localparam int unsigned SUBSCRIPTIONS = NUM_SUBS;
  localparam longint RESULT_STAGE_FIRST = 5;
  localparam longint RESULT_STAGE_LAST = 9;
  localparam longint S3_DELAY = 3;
  localparam longint S5_DELAY = 5;
  localparam longint UPDATE_DELAY = 2;
  localparam longint FLAG_WINDOW = 3;
  localparam longint S9_DELAY = 9;
  localparam int unsigned DRAIN_CYCLES = 14;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;
  localparam longint unsigned HALF_UNITS_NS = 64'h0020_0000_0000_0000;

  typedef enum {
    ITEM_TOKEN,
    ITEM_IDLE
  } item_kind_e;

  typedef struct {
    item_kind_e       kind;
    int unsigned      slot;
    int unsigned      idle;
    bit               fixed_time;
    dmp_match_token_t item;
  } item_t;

  typedef struct {
    longint           s0;
    dmp_host_result_t result;
  } host_expect_t;

  typedef struct {
    longint          s0;
    dmp_rmw_expect_t expect_item;
  } update_expect_t;

  // Design under test and its inputs
  logic                          clk;
  logic                          rst_n;
  logic                          init_units_active;
  logic              [SUB_W-1:0] init_units_index;
  logic                          init_units_ready;
  dmp_match_token_t              table_rmw_token_s3;
  logic                          rmw_sup_lookup_valid_s4;
  logic              [SUB_W-1:0] rmw_sup_lookup_sub_id_s4;
  logic                          sup_rmw_flag_s6;
  logic                          rmw_sup_update_valid_s7;
  dmp_sup_update_t               rmw_sup_update_s7;
  logic                          rmw_verdict_result_valid_s9;
  dmp_frame_result_t             rmw_verdict_result_s9;
  logic                          rmw_regs_result_valid;
  dmp_host_result_t              rmw_regs_result;

  dmp_init_ctrl u_init_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_units_active(init_units_active),
      .init_units_index (init_units_index),
      .init_units_ready (init_units_ready)
  );

  dmp_state_rmw #(
      .SUBSCRIPTIONS(SUBSCRIPTIONS)
  ) u_state_rmw (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .init_units_active          (init_units_active),
      .init_units_index           (init_units_index),
      .table_rmw_token_s3         (table_rmw_token_s3),
      .rmw_sup_lookup_valid_s4    (rmw_sup_lookup_valid_s4),
      .rmw_sup_lookup_sub_id_s4   (rmw_sup_lookup_sub_id_s4),
      .sup_rmw_flag_s6            (sup_rmw_flag_s6),
      .rmw_sup_update_valid_s7    (rmw_sup_update_valid_s7),
      .rmw_sup_update_s7          (rmw_sup_update_s7),
      .rmw_verdict_result_valid_s9(rmw_verdict_result_valid_s9),
      .rmw_verdict_result_s9      (rmw_verdict_result_s9),
      .rmw_regs_result_valid      (rmw_regs_result_valid),
      .rmw_regs_result            (rmw_regs_result)
  );

  // Test state
  dmp_rmw_reference              reference;
  string                         test_name;
  int unsigned                   errors;
  longint                        cycle;
  longint                        cycle_limit;
  longint                        ready_cycle;
  dmp_match_token_t              token_by_s0        [longint];
  dmp_frame_result_t             verdict_expect     [longint];
  host_expect_t                  host_expect        [            $];
  update_expect_t                update_expect      [longint];
  int                            host_latency;
  item_t                         pending            [            $];

  // Traffic mix
  int unsigned                   active_subs        [            $];
  int unsigned                   random_left;
  int unsigned                   load_permille;
  int unsigned                   host_permille;
  int unsigned                   sweep_permille;
  int unsigned                   mismatch_permille;
  int unsigned                   jump_permille;
  int unsigned                   reset_per_100k;
  int unsigned                   reset_hold;

  // Sweeper alarms as the supervision unit raises them
  bit                            sweep_valid_now;
  int unsigned                   sweep_sub_now;
  bit                            sweep_valid_next;
  int unsigned                   sweep_sub_next;
  bit                            lookup_valid_prev;
  int unsigned                   lookup_sub_prev;

  // Time of day
  logic              [TOD_W-1:0] tod_now;
  bit                            tod_odd;

  // Next-cycle drive values
  dmp_match_token_t              next_token_s3;
  logic                          next_flag_s6;

  // Statistics
  int unsigned                   tokens_issued;
  int unsigned                   reason_count       [  NUM_REASONS];
  int unsigned                   late_count;
  int unsigned                   clear_count;
  int unsigned                   sweep_count;
  int unsigned                   sweep_meet_count;
  int unsigned                   forward_count      [          1:4];
  int unsigned                   flag_ignored_count;
  longint                        last_write_s0      [SUBSCRIPTIONS];
  int unsigned                   host_count;
  int unsigned                   reset_count;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned slot_of(longint at_cycle);
    return int'((at_cycle - ready_cycle) % longint'(SLOT_PERIOD));
  endfunction

  function automatic bit [31:0] next_count(bit [31:0] value);
    return value == 32'hFFFF_FFFF ? 32'd1 : value + 32'd1;
  endfunction

  // Token builders
  function automatic dmp_match_token_t idle_token();
    dmp_match_token_t item;
    item = '0;
    item.token.host = 1'($urandom);
    item.sub_id = SUB_W'($urandom);
    item.token.cmd.opcode = dmp_cmd_e'(4'($urandom_range(9)));
    return item;
  endfunction

  function automatic dmp_match_token_t frame_token(int unsigned sub, bit [31:0] st_num,
                                                   bit [31:0] sq_num);
    dmp_match_token_t item;
    item = '0;
    item.token.valid = 1'b1;
    item.token.desc.goose_ok = 1'b1;
    item.token.desc.parse_reason = REASON_INITIAL;
    item.token.desc.key = KEY_W'({$urandom, $urandom, $urandom});
    item.token.desc.hash0 = BUCKET_W'($urandom);
    item.token.desc.hash1 = BUCKET_W'($urandom);
    item.token.desc.st_num = st_num;
    item.token.desc.sq_num = sq_num;
    item.token.desc.conf_rev = reference.config_word[sub].conf_rev;
    item.token.desc.simulation = reference.config_word[sub].sim_mode;
    item.token.desc.nds_com = 1'b0;
    item.token.desc.tal_ns = random_tal();
    item.hit = 1'b1;
    item.sub_id = SUB_W'(sub);
    return item;
  endfunction

  function automatic dmp_match_token_t host_token(dmp_cmd_e opcode, int unsigned sub);
    dmp_match_token_t item;
    item = '0;
    item.token.valid = 1'b1;
    item.token.host = 1'b1;
    item.token.port = PORT_W'($urandom);
    item.token.cmd.opcode = opcode;
    item.token.cmd.sub_id = SUB_W'(sub);
    item.token.cmd.way = 1'($urandom);
    item.token.cmd.bucket = BUCKET_W'($urandom);
    item.hit = 1'($urandom);
    item.sub_id = SUB_W'($urandom);
    item.table_result = $bits(dmp_table_result_t)'({$urandom, $urandom, $urandom, $urandom});
    return item;
  endfunction

  function automatic dmp_match_token_t config_token(int unsigned sub, bit [31:0] conf_rev,
                                                    bit sim_mode, bit sup_enable, bit clear);
    dmp_match_token_t item;
    item = host_token(CMD_CONFIG_WRITE, sub);
    item.token.cmd.config_word.conf_rev = conf_rev;
    item.token.cmd.config_word.sim_mode = sim_mode;
    item.token.cmd.config_word.sup_enable = sup_enable;
    item.token.cmd.config_word.reserved = 6'($urandom);
    item.token.cmd.clear_state = clear;
    return item;
  endfunction

  function automatic logic [TAL_NS_W-1:0] random_tal();
    int unsigned choice;
    choice = $urandom_range(9);
    case (choice)
      0: return '0;
      1: return TAL_NS_W'(64'hFFFF_FFFF * 64'd1_000_000);
      2, 3: return TAL_NS_W'($urandom_range(4000));
      4: return TAL_NS_W'({$urandom, $urandom});
      default: return TAL_NS_W'(64'($urandom_range(2000)) * 64'd1_000_000);
    endcase
  endfunction

  // Counter values around a stored one
  function automatic bit [31:0] near_count(bit [31:0] base);
    int unsigned choice;
    choice = $urandom_range(21);
    case (choice)
      0, 1, 2, 3, 4, 5, 6: return base;
      7, 8, 9, 10: return next_count(base);
      11: return base + 32'd2 + 32'($urandom_range(3));
      12: return base - 32'd1 - 32'($urandom_range(2));
      13: return base + 32'h7FFF_FFFF;
      14: return base + 32'h8000_0000;
      15: return base + 32'h7FFF_FFFE + 32'($urandom_range(3));
      16: return 32'd0;
      17: return 32'hFFFF_FFFF;
      18: return 32'hFFFF_FFFE;
      19: return 32'd1;
      default: return $urandom;
    endcase
  endfunction

  function automatic dmp_match_token_t random_frame(int unsigned sub);
    dmp_match_token_t item;
    bit [31:0] st_num;
    bit [31:0] sq_num;
    st_num = near_count(reference.st_num[sub]);
    if (st_num == reference.st_num[sub]) sq_num = near_count(reference.sq_num[sub]);
    else sq_num = $urandom_range(3) == 0 ? $urandom : 32'($urandom_range(2));
    item = frame_token(sub, st_num, sq_num);

    // Failed checks and non-matching outcomes
    if ($urandom_range(999) < mismatch_permille) begin
      case ($urandom_range(
          4
      ))
        0: item.token.desc.simulation = ~item.token.desc.simulation;
        1: item.token.desc.conf_rev = item.token.desc.conf_rev ^ (32'd1 << $urandom_range(31));
        2: item.token.desc.nds_com = 1'b1;
        3: begin
          item.hit = 1'b0;
          item.sub_id = SUB_W'($urandom);
        end
        default: begin
          item.token.desc.goose_ok = 1'b0;
          item.token.desc.parse_reason = dmp_reason_e'(5'($urandom_range(10, 17)));

          // The parser reason wins even if the table claims a hit
          item.hit = 1'($urandom);
          item.sub_id = SUB_W'($urandom);
        end
      endcase
      if ($urandom_range(3) == 0) item.token.desc.nds_com = 1'b1;
    end
    return item;
  endfunction

  function automatic dmp_match_token_t random_host(int unsigned sub);
    dmp_match_token_t item;
    int unsigned choice;
    dmp_config_t current;
    current = reference.config_word[sub];
    choice  = $urandom_range(99);
    if (choice < 30) item = host_token(CMD_STATE_READ, sub);
    else if (choice < 40) item = host_token(CMD_CONFIG_READ, sub);
    else if (choice < 55) begin
      if ($urandom_range(3) == 0) begin
        current.conf_rev   = $urandom_range(3) == 0 ? $urandom : current.conf_rev;
        current.sim_mode   = $urandom_range(3) == 0 ? ~current.sim_mode : current.sim_mode;
        current.sup_enable = 1'($urandom);
      end
      item =
          config_token(sub, current.conf_rev, current.sim_mode, current.sup_enable, 1'($urandom));
    end else if (choice < 65) item = host_token(CMD_STATE_RESET, sub);
    else item = host_token(dmp_cmd_e'(4'($urandom_range(1, 5))), sub);
    return item;
  endfunction

  function automatic int unsigned pick_sub();
    return active_subs[$urandom_range(active_subs.size()-1)];
  endfunction

  // Queue directed work
  function automatic void push_token(int unsigned slot, dmp_match_token_t item);
    item_t entry;
    entry.kind = ITEM_TOKEN;
    entry.slot = slot;
    entry.idle = 0;
    entry.fixed_time = 1'b0;
    entry.item = item;
    pending.push_back(entry);
  endfunction

  function automatic void push_timed(int unsigned slot, dmp_match_token_t item);
    push_token(slot, item);
    pending[$].fixed_time = 1'b1;
  endfunction

  function automatic void push_idle(int unsigned count);
    item_t entry;
    entry = '{kind: ITEM_IDLE, slot: 0, idle: count, fixed_time: 1'b0, item: '0};
    if (count > 0) pending.push_back(entry);
  endfunction

  // Place a token on its slot at an exact S0 distance from the one before
  function automatic void push_after(int unsigned distance, int unsigned slot,
                                     dmp_match_token_t item);
    if (distance > SLOT_PERIOD) push_idle(distance - SLOT_PERIOD);
    push_token(slot, item);
  endfunction

  // Choose the token that enters S0 in the given cycle
  function automatic dmp_match_token_t generate_token(longint s0);
    dmp_match_token_t item;
    int unsigned slot;
    bit issue;
    slot  = slot_of(s0);
    item  = idle_token();
    issue = 1'b0;
    if (pending.size() > 0) begin
      if (pending[0].kind == ITEM_IDLE) begin
        pending[0].idle--;
        if (pending[0].idle == 0) void'(pending.pop_front());
      end else if (pending[0].slot == slot) begin
        item  = pending[0].item;
        issue = !pending[0].fixed_time;
        void'(pending.pop_front());
        finish_token(item, slot, issue);
      end
    end else if (random_left > 0 && $urandom_range(999) < load_permille) begin
      if (slot == HOST_SLOT) begin
        if ($urandom_range(999) < host_permille) begin
          item = random_host(pick_sub());
          random_left--;
        end
      end else begin
        item = random_frame(pick_sub());
        random_left--;
      end
      finish_token(item, slot, 1'b1);
    end
    return item;
  endfunction

  function automatic void finish_token(ref dmp_match_token_t item, input int unsigned slot,
                                       input bit stamp);
    int unsigned wait_cycles;
    if (!item.token.valid) return;
    tokens_issued++;
    if (tokens_issued % 5000 == 0) $display("cycle %0d: %0d tokens issued", cycle, tokens_issued);
    if (item.token.host) begin
      host_count++;
      return;
    end
    item.token.port = PORT_W'(slot);
    wait_cycles = $urandom_range(8);
    item.token.slot_wait = SLOT_W'(wait_cycles);
    if (stamp) begin
      item.token.desc.timestamp = tod_now - 64'(longint'(PARSE_CYCLES + wait_cycles) * 12)
          - 64'($urandom_range(11));
    end
  endfunction

  // Readable forms of the compared words
  function automatic string show_result(dmp_frame_result_t result);
    return $sformatf(
        "port %0d wait %0d reason %s hit %0b sub %0d T %h",
        result.port,
        result.slot_wait,
        result.reason.name(),
        result.hit,
        result.sub_id,
        result.timestamp
    );
  endfunction

  function automatic string show_update(dmp_sup_update_t update);
    return $sformatf(
        "write %0b enable %0b armed %0b deadline %h flag_clear %0b alarm %0b clear %0b sub %0d",
        update.write_deadline,
        update.deadline_word.sup_enable,
        update.deadline_word.armed,
        update.deadline_word.deadline,
        update.flag_clear,
        update.record_alarm,
        update.record_clear,
        update.sub_id
    );
  endfunction

  function automatic string show_host(dmp_host_result_t result);
    return $sformatf(
        "%s st %h sq %h valid %0b armed %0b deadline %h flag %0b config %h table %h",
        result.opcode.name(),
        result.state.st_num,
        result.state.sq_num,
        result.state.state_valid,
        result.state.armed,
        result.state.deadline,
        result.alarm_flag,
        result.config_word,
        result.table_result
    );
  endfunction

  // Compare the outputs of one cycle with the reference
  function automatic void check_cycle();
    dmp_rmw_expect_t expect_item;
    dmp_match_token_t item;
    longint s0;
    host_expect_t host_item;
    update_expect_t update_item;
    int latency;
    int unsigned sub;
    bit flag_before;
    bit flag_ignored;

    // Sweeper decision of this cycle acts before the token at S5
    if (sweep_valid_now) begin
      reference.sweeper_alarm(sweep_sub_now);
      sweep_count++;
    end

    // Apply the token at S5 atomically
    s0 = cycle - S5_DELAY;
    expect_item = '{default: 0};
    next_flag_s6 = 1'($urandom);
    if (token_by_s0.exists(s0)) begin
      item = token_by_s0[s0];
      token_by_s0.delete(s0);
      sub = int'(item.token.host ? item.token.cmd.sub_id : item.sub_id);
      flag_before = reference.alarm[sub];
      expect_item = reference.apply(item);

      // The flag as the supervision unit gives it one cycle later. It is not
      // defined after a write of the entry by one of the three tokens ahead.
      if (expect_item.flag_needed) begin
        sub = expect_item.flag_sub;
        flag_ignored = last_write_s0[sub] >= 0 && s0 - last_write_s0[sub] <= FLAG_WINDOW;
        next_flag_s6 = flag_ignored ? 1'b1 : flag_before;
        if (flag_ignored) flag_ignored_count++;
      end
      if (expect_item.verdict_valid) begin
        verdict_expect[s0+S9_DELAY] = expect_item.verdict;
        reason_count[expect_item.verdict.reason]++;
      end
      if (expect_item.host_valid) host_expect.push_back('{s0: s0, result: expect_item.host});
      if (expect_item.update.record_alarm) late_count++;
      if (expect_item.update.record_clear) clear_count++;

      // Distance to the last writer of the same subscription
      if (expect_item.update_valid) begin
        sub = int'(expect_item.update.sub_id);
        if (last_write_s0[sub] >= 0 && s0 - last_write_s0[sub] <= 4) begin
          forward_count[int'(s0-last_write_s0[sub])]++;
        end
        last_write_s0[sub] = s0;
      end
    end

    // Supervision update, two cycles after S5
    update_expect[cycle+UPDATE_DELAY] = '{s0: s0, expect_item: expect_item};
    update_item = '{s0: cycle - S5_DELAY - UPDATE_DELAY, expect_item: '{default: 0}};
    if (update_expect.exists(cycle)) begin
      update_item = update_expect[cycle];
      update_expect.delete(cycle);
    end
    if (rmw_sup_update_valid_s7 !== update_item.expect_item.update_valid) begin
      fail($sformatf(
           "update valid %b, expected %b (S0 %0d)",
           rmw_sup_update_valid_s7,
           update_item.expect_item.update_valid,
           update_item.s0
           ));
    end else if (update_item.expect_item.update_valid) begin
      if (rmw_sup_update_s7.write_deadline !== 1'b1
          || rmw_sup_update_s7.sub_id !== update_item.expect_item.update.sub_id
          || rmw_sup_update_s7.deadline_word.armed
          !== update_item.expect_item.update.deadline_word.armed
          || rmw_sup_update_s7.record_alarm !== update_item.expect_item.update.record_alarm
          || rmw_sup_update_s7.record_clear !== update_item.expect_item.update.record_clear
          || (update_item.expect_item.update.flag_clear && rmw_sup_update_s7.flag_clear !== 1'b1)
          || (!update_item.expect_item.update_disarm
              && rmw_sup_update_s7.deadline_word
              !== update_item.expect_item.update.deadline_word)) begin
        fail($sformatf(
             "update %s, expected %s (S0 %0d)",
             show_update(
                 rmw_sup_update_s7
             ),
             show_update(
                 update_item.expect_item.update
             ),
             update_item.s0
             ));
      end
    end

    // A sweeper alarm in the S5 cycle of its own subscription
    if (sweep_valid_now && expect_item.flag_needed && expect_item.flag_sub == sweep_sub_now) begin
      sweep_meet_count++;
    end

    // Flag lookup one cycle ahead of S5
    if (expect_item.flag_needed
        && (!lookup_valid_prev || lookup_sub_prev != expect_item.flag_sub)) begin
      fail($sformatf("no flag lookup of subscription %0d for S0 %0d", expect_item.flag_sub, s0));
    end

    // Frame result at S9
    if (verdict_expect.exists(cycle)) begin
      if (rmw_verdict_result_valid_s9 !== 1'b1) begin
        fail($sformatf("missing verdict result of S0 %0d", cycle - S9_DELAY));
      end else if (rmw_verdict_result_s9 !== verdict_expect[cycle]) begin
        fail($sformatf(
             "verdict result %s, expected %s (S0 %0d)",
             show_result(
                 rmw_verdict_result_s9
             ),
             show_result(
                 verdict_expect[cycle]
             ),
             cycle - S9_DELAY
             ));
      end
      verdict_expect.delete(cycle);
    end else if (rmw_verdict_result_valid_s9 !== 1'b0) begin
      fail($sformatf("unexpected verdict result valid %b", rmw_verdict_result_valid_s9));
    end

    // Host results in order at one fixed stage
    if (rmw_regs_result_valid === 1'b1) begin
      if (host_expect.size() == 0) begin
        fail("unexpected host result");
      end else begin
        host_item = host_expect.pop_front();
        latency   = int'(cycle - host_item.s0);
        if (host_latency < 0) host_latency = latency;
        if (latency < RESULT_STAGE_FIRST || latency > RESULT_STAGE_LAST
            || latency != host_latency) begin
          fail($sformatf(
               "host result of S0 %0d at S%0d, earlier ones at S%0d",
               host_item.s0,
               latency,
               host_latency
               ));
        end
        if (rmw_regs_result !== host_item.result) begin
          fail($sformatf(
               "host result %s, expected %s (S0 %0d)",
               show_host(
                   rmw_regs_result
               ),
               show_host(
                   host_item.result
               ),
               host_item.s0
               ));
        end
      end
    end else if (rmw_regs_result_valid !== 1'b0) begin
      fail("host result valid is unknown");
    end
    if (host_expect.size() > 0 && cycle - host_expect[0].s0 > RESULT_STAGE_LAST) begin
      fail($sformatf("missing host result of S0 %0d", host_expect[0].s0));
      void'(host_expect.pop_front());
    end
  endfunction

  // Sweeper alarms for the next cycle, on armed subscriptions with a clear
  // flag that no token at S5 in the three cycles before wrote
  function automatic void choose_sweep();
    int unsigned sub;
    sweep_valid_next = 1'b0;
    sweep_sub_next   = 0;
    if (active_subs.size() == 0 || $urandom_range(999) >= sweep_permille) return;
    sub = pick_sub();
    if (last_write_s0[sub] >= 0 && last_write_s0[sub] + S5_DELAY + FLAG_WINDOW > cycle) return;
    if (reference.armed[sub] && !reference.alarm[sub]) begin
      sweep_valid_next = 1'b1;
      sweep_sub_next   = sub;
    end
  endfunction

  // Forget everything in flight at a reset. Config writes up to the token at
  // S5 have passed S4 and changed the array, as the reference has them.
  function automatic void reset_models();
    token_by_s0.delete();
    verdict_expect.delete();
    host_expect.delete();
    update_expect.delete();
    pending.delete();
    reference.clear_states();
    for (int sub = 0; sub < SUBSCRIPTIONS; sub++) begin
      last_write_s0[sub] = -1;
    end
    sweep_valid_now = 1'b0;
    sweep_valid_next = 1'b0;
    lookup_valid_prev = 1'b0;
    ready_cycle = -1;
    next_token_s3 = idle_token();
  endfunction

  // Per-cycle testbench work, sampled mid-cycle
  always @(negedge clk) begin
    if (reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) rst_n <= 1'b1;
    end else if (rst_n) begin
      if (ready_cycle < 0 && init_units_ready) ready_cycle = cycle;
      check_cycle();
      lookup_valid_prev = rmw_sup_lookup_valid_s4 === 1'b1;
      lookup_sub_prev   = int'(rmw_sup_lookup_sub_id_s4);
      choose_sweep();

      // Next token into S0 and the one reaching S3
      if (ready_cycle >= 0) token_by_s0[cycle+1] = generate_token(cycle + 1);
      if (token_by_s0.exists(cycle + 1 - S3_DELAY)) begin
        next_token_s3 = token_by_s0[cycle+1-S3_DELAY];
        if (!next_token_s3.token.valid) token_by_s0.delete(cycle + 1 - S3_DELAY);
      end else begin
        next_token_s3 = idle_token();
      end

      // Random reset in mid-traffic
      if (reset_per_100k > 0 && random_left > 0 && ready_cycle >= 0 && $urandom_range(
              99_999
          ) < reset_per_100k) begin
        $display("cycle %0d: reset in mid-traffic", cycle);
        reset_count++;
        rst_n <= 1'b0;
        reset_hold = 3;
        reset_models();
      end
    end
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

  // The token register of the table clears on reset like the real one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_rmw_token_s3 <= '0;
    else table_rmw_token_s3 <= next_token_s3;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      sup_rmw_flag_s6 <= next_flag_s6;
      sweep_valid_now <= sweep_valid_next;
      sweep_sub_now <= sweep_sub_next;
      tod_now <= tod_now + (tod_odd ? 64'd13 : 64'd12);
      tod_odd <= ~tod_odd;
      if (random_left > 0 && $urandom_range(999) < jump_permille) begin
        case ($urandom_range(
            4
        ))
          0: tod_now <= tod_now + 64'($urandom_range(5000)) * 64'd1_000_000;
          1: tod_now <= tod_now + HALF_UNITS_NS - 64'($urandom_range(4096));
          2: tod_now <= tod_now - 64'($urandom_range(100_000));
          3: tod_now <= tod_now + {$urandom, $urandom};
          default: tod_now <= tod_now + 64'($urandom_range(50_000));
        endcase
      end
    end
  end

  task automatic wait_idle();
    while (pending.size() > 0 || random_left > 0 || ready_cycle < 0) @(negedge clk);
    repeat (DRAIN_CYCLES) @(negedge clk);
  endtask

  // Program every active subscription
  task automatic configure_all();
    bit [31:0] conf_rev;
    foreach (active_subs[index]) begin
      conf_rev = $urandom_range(3) == 0 ? $urandom : 32'd1;
      push_token(HOST_SLOT, config_token(
                 active_subs[index], conf_rev, $urandom_range(4) == 0, $urandom_range(3) != 0, 1'b0
                 ));
    end
    wait_idle();
  endtask

  // Read back every active subscription
  task automatic read_all();
    foreach (active_subs[index]) begin
      push_token(HOST_SLOT, host_token(CMD_STATE_READ, active_subs[index]));
      push_token(HOST_SLOT, host_token(CMD_CONFIG_READ, active_subs[index]));
    end
    wait_idle();
  endtask

  task automatic use_subs(int unsigned count);
    active_subs.delete();
    for (int index = 0; index < count; index++) begin
      active_subs.push_back(count == SUBSCRIPTIONS ? index : $urandom_range(SUBSCRIPTIONS - 1));
    end
  endtask

  task automatic run_random(int unsigned count);
    random_left = count;
    wait_idle();
  endtask

  // Reload a subscription with known counters through an initial frame
  task automatic load_state(int unsigned sub, bit [31:0] st_num, bit [31:0] sq_num);
    push_token(HOST_SLOT, host_token(CMD_STATE_RESET, sub));
    push_token($urandom_range(7), frame_token(sub, st_num, sq_num));
  endtask

  // Same subscription at every slot distance
  task automatic test_adjacent();
    int unsigned sub;
    int unsigned first_slot;
    int unsigned second_slot;
    bit [31:0] st_num;
    bit [31:0] sq_num;
    dmp_match_token_t second;
    use_subs(3);
    configure_all();
    for (int unsigned distance = 1; distance <= 12; distance++) begin
      for (int pattern = 0; pattern < 8; pattern++) begin
        sub = pick_sub();
        st_num = $urandom_range(3) == 0 ? 32'hFFFF_FFFE : 32'($urandom_range(1000, 2000));
        sq_num = 32'($urandom_range(5));
        load_state(sub, st_num, sq_num);
        push_idle(4);
        first_slot  = $urandom_range(7);
        second_slot = (first_slot + distance) % SLOT_PERIOD;
        push_token(first_slot, frame_token(sub, next_count(st_num), 0));
        case (pattern)
          0: second = frame_token(sub, next_count(st_num), 0);
          1: second = frame_token(sub, next_count(st_num), 1);
          2: second = frame_token(sub, next_count(next_count(st_num)), 0);
          3: second = frame_token(sub, st_num, sq_num + 1);
          4: second = frame_token(sub, next_count(st_num) + 32'h7FFF_FFFF, 0);
          5: begin
            second = frame_token(sub, next_count(st_num), 2);
            second.token.desc.conf_rev = ~second.token.desc.conf_rev;
          end
          6: second = frame_token(sub, next_count(st_num), 1);
          default: second = frame_token(sub, next_count(st_num), 0);
        endcase

        // The host slot takes a state read or a reset instead
        if (second_slot == HOST_SLOT) begin
          second = host_token(pattern % 2 == 0 ? CMD_STATE_READ : CMD_STATE_RESET, sub);
        end
        push_after(distance, second_slot, second);

        // A third and fourth token in the next slots
        if (pattern >= 6) begin
          push_token((second_slot + 1) % SLOT_PERIOD,
                     (second_slot + 1) % SLOT_PERIOD == HOST_SLOT ? host_token(CMD_STATE_READ, sub
                     ) : frame_token(sub, next_count(st_num), 2));
          push_token((second_slot + 2) % SLOT_PERIOD,
                     (second_slot + 2) % SLOT_PERIOD == HOST_SLOT ? host_token(CMD_STATE_READ, sub
                     ) : frame_token(sub, next_count(next_count(st_num)), 0));
        end
        push_idle($urandom_range(6));
      end
      wait_idle();
    end

    // Every forwarding register must have been used
    for (int distance = 1; distance <= 4; distance++) begin
      if (forward_count[distance] == 0) fail($sformatf("no writer at S0 distance %0d", distance));
    end
  endtask

  // Counter wrap and half-range edges
  task automatic test_rollover();
    bit [31:0] bases[$];
    bit [31:0] deltas[$];
    int unsigned sub;
    int unsigned slot;
    use_subs(4);
    configure_all();
    bases = '{
        32'd1,
        32'd5,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h8000_0001,
        32'hFFFF_FFFE,
        32'hFFFF_FFFF
    };
    deltas = '{
        32'd0,
        32'd1,
        32'd2,
        32'h7FFF_FFFD,
        32'h7FFF_FFFE,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h8000_0001,
        32'hFFFF_FFFE,
        32'hFFFF_FFFF
    };
    foreach (bases[base_index]) begin
      foreach (deltas[delta_index]) begin
        for (int field = 0; field < 2; field++) begin
          sub = pick_sub();
          load_state(sub, bases[base_index], bases[base_index]);
          slot = $urandom_range(7);
          if (field == 0) begin
            push_after($urandom_range(1, 4), slot, frame_token(
                       sub, bases[base_index] + deltas[delta_index], 7));
          end else begin
            push_after($urandom_range(1, 4), slot, frame_token(
                       sub, bases[base_index], bases[base_index] + deltas[delta_index]));
          end

          // Received zero lands next to the wrap
          push_token((slot + 1) % HOST_SLOT, frame_token(sub, 32'd0, 32'd0));
          push_token((slot + 2) % HOST_SLOT, frame_token(sub, 32'd1, 32'd0));
        end
      end
      wait_idle();
    end

    // A received value next to the wrap is the same value
    for (int run = 0; run < 4; run++) begin
      sub = pick_sub();
      load_state(sub, 32'hFFFF_FFFF, 32'd5);
      push_after(run + 1, $urandom_range(7), frame_token(sub, 32'd0, 32'd6));
      push_token(HOST_SLOT, host_token(CMD_STATE_READ, sub));
      push_token(0, frame_token(sub, 32'hFFFF_FFFF, 32'd7));
      push_token(1, frame_token(sub, 32'hFFFF_FFFF, 32'd0));
      load_state(sub, 32'd9, 32'hFFFF_FFFF);
      push_after(run + 1, $urandom_range(7), frame_token(sub, 32'd9, 32'd0));
      push_token(HOST_SLOT, host_token(CMD_STATE_READ, sub));
      wait_idle();
    end

    // Sequences that step across the wrap one by one
    for (int run = 0; run < 6; run++) begin
      sub = pick_sub();
      load_state(sub, 32'hFFFF_FFFD, 32'hFFFF_FFFD);
      for (int step = 0; step < 6; step++) begin
        push_token(step % HOST_SLOT, frame_token(sub, 32'hFFFF_FFFD, 32'hFFFF_FFFD + step));
      end
      for (int step = 0; step < 6; step++) begin
        push_token((step + 3) % HOST_SLOT, frame_token(sub, 32'hFFFF_FFFD + step, 32'd0));
      end
      wait_idle();
    end
    mismatch_permille = 50;
    run_random(4000);
  endtask

  // Simulation, confRev and ndsCom checks
  task automatic test_checks();
    int unsigned sub;
    dmp_match_token_t item;
    dmp_config_t current;
    use_subs(3);
    configure_all();
    for (int run = 0; run < 60; run++) begin
      sub = pick_sub();
      current = reference.config_word[sub];
      load_state(sub, 32'd10, 32'd0);
      push_idle(2);
      for (int step = 0; step < 6; step++) begin
        item = frame_token(sub, 32'd11 + 32'(step / 2), 32'(step % 2));
        case ($urandom_range(
            5
        ))
          0: item.token.desc.simulation = ~item.token.desc.simulation;
          1: item.token.desc.conf_rev = item.token.desc.conf_rev + 32'd1;
          2: item.token.desc.nds_com = 1'b1;
          3: begin
            item.token.desc.simulation = ~item.token.desc.simulation;
            item.token.desc.conf_rev = ~item.token.desc.conf_rev;
            item.token.desc.nds_com = 1'b1;
          end
          4: begin
            item.token.desc.conf_rev = ~item.token.desc.conf_rev;
            item.token.desc.nds_com  = 1'b1;
          end
          default: ;
        endcase
        push_token(step % HOST_SLOT, item);
      end

      // A mode change with and without the clear option between frames
      if (run % 3 == 0) begin
        push_token(
            HOST_SLOT, config_token(
            sub, current.conf_rev + 32'(run % 2), ~current.sim_mode, current.sup_enable, 1'(run % 2)
            ));
        item = frame_token(sub, 32'd11, 32'd5);
        item.token.desc.simulation = ~current.sim_mode;
        item.token.desc.conf_rev = current.conf_rev + 32'(run % 2);
        push_token(0, item);
      end
      wait_idle();
    end
    mismatch_permille = 300;
    run_random(4000);
  endtask

  // Host commands between frames of one subscription
  task automatic test_host();
    int unsigned sub;
    dmp_config_t current;
    dmp_cmd_e opcode;
    use_subs(4);

    // Init cleared every state word
    for (int read = 0; read < 16; read++) begin
      push_token(HOST_SLOT, host_token(CMD_STATE_READ, $urandom_range(SUBSCRIPTIONS - 1)));
    end
    configure_all();
    for (int run = 0; run < 120; run++) begin
      sub = pick_sub();
      current = reference.config_word[sub];
      push_token(6, frame_token(sub, 32'(run), 32'd0));
      push_token(7, frame_token(sub, 32'(run), 32'd1));
      case (run % 6)
        0: opcode = CMD_STATE_READ;
        1: opcode = CMD_STATE_RESET;
        2: opcode = CMD_CONFIG_WRITE;
        3: opcode = CMD_CONFIG_READ;
        4: opcode = dmp_cmd_e'(4'($urandom_range(1, 5)));
        default: opcode = CMD_CONFIG_WRITE;
      endcase
      if (opcode == CMD_CONFIG_WRITE) begin
        current.sup_enable = 1'($urandom);
        push_token(HOST_SLOT, config_token(
                   sub, current.conf_rev, current.sim_mode, current.sup_enable, run % 6 == 2));
      end else begin
        push_token(HOST_SLOT, host_token(opcode, sub));
      end
      push_token(0, frame_token(sub, 32'(run), 32'd2));
      push_token(1, frame_token(sub, 32'(run + 1), 32'd0));
      push_token(HOST_SLOT, host_token(CMD_STATE_READ, sub));
      if (run % 10 == 9) wait_idle();
    end
    wait_idle();
    host_permille  = 1000;
    sweep_permille = 200;
    run_random(6000);
  endtask

  // Late refreshes and deadline edges
  task automatic test_late();
    int unsigned sub;
    dmp_match_token_t item;
    bit [45:0] stored;
    longint signed offsets[$];
    use_subs(3);
    configure_all();
    offsets = '{
        -2,
        -1,
        0,
        1,
        2,
        3,
        64'sh0000_1FFF_FFFF_FFFF,
        64'sh0000_2000_0000_0000,
        64'sh0000_1FFF_FFFF_FFFE,
        64'sh0000_2000_0000_0001,
        -64'sh0000_2000_0000_0000
    };
    for (int run = 0; run < 3; run++) begin
      foreach (offsets[index]) begin
        sub = pick_sub();
        load_state(sub, 32'd100, 32'd0);
        wait_idle();

        // Stamp the next frame relative to the stored deadline
        stored = reference.deadline[sub];
        item = frame_token(sub, 32'd100, 32'd1);
        item.token.desc.timestamp = {
          10'($urandom), stored + 46'd1 + 46'(offsets[index]), 8'($urandom)
        };
        item.token.desc.tal_ns = run == 0 ? '0 : random_tal();
        push_timed($urandom_range(7), item);

        // Sweeper alarms may land on it
        if (run == 2) sweep_permille = 500;
        wait_idle();
        sweep_permille = 0;
      end
    end

    // TAL at both ends
    for (int run = 0; run < 20; run++) begin
      sub = pick_sub();
      item = frame_token(sub, 32'(run + 200), 32'd0);
      item.token.desc.tal_ns = run % 2 == 0 ? '0 : TAL_NS_W'(64'hFFFF_FFFF * 64'd1_000_000);
      item.token.desc.timestamp = {$urandom, $urandom};
      push_timed($urandom_range(7), item);
      push_token(HOST_SLOT, host_token(CMD_STATE_READ, sub));
    end
    wait_idle();
    sweep_permille = 100;
    jump_permille  = 20;
    run_random(6000);
  endtask

  task automatic finish_test();
    dmp_reason_e reason_name;
    wait_idle();
    read_all();
    if (verdict_expect.size() != 0 || host_expect.size() != 0) begin
      fail($sformatf(
           "%0d verdict and %0d host results never came", verdict_expect.size(), host_expect.size()
           ));
    end
    $display("tokens %0d, host %0d, sweeper alarms %0d, late %0d, clears %0d, resets %0d",
             tokens_issued, host_count, sweep_count, late_count, clear_count, reset_count);
    $display("writers at S0 distance 1..4: %0d %0d %0d %0d", forward_count[1], forward_count[2],
             forward_count[3], forward_count[4]);
    $display("sweeper alarms in the S5 cycle of their subscription: %0d", sweep_meet_count);
    $display("flags ignored after a write within %0d tokens: %0d", FLAG_WINDOW, flag_ignored_count);
    for (int reason = 0; reason < NUM_REASONS; reason++) begin
      reason_name = dmp_reason_e'(reason);
      if (reason_count[reason] > 0)
        $display("reason %s: %0d", reason_name.name(), reason_count[reason]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rmw_random";
    $display("test %s", test_name);
    reference = new(SUBSCRIPTIONS);
    errors = 0;
    cycle = 0;
    cycle_limit = 400_000;
    host_latency = -1;
    random_left = 0;
    load_permille = 1000;
    host_permille = 600;
    sweep_permille = 20;
    mismatch_permille = 60;
    jump_permille = 2;
    reset_per_100k = 0;
    reset_hold = 0;
    tod_now = {$urandom, $urandom};
    tod_odd = 1'b0;
    sweep_valid_now = 1'b0;
    sweep_valid_next = 1'b0;
    lookup_valid_prev = 1'b0;
    ready_cycle = -1;
    next_flag_s6 = 1'b0;
    next_token_s3 = '0;
    sup_rmw_flag_s6 = 1'b0;
    flag_ignored_count = 0;
    for (int sub = 0; sub < SUBSCRIPTIONS; sub++) begin
      last_write_s0[sub] = -1;
    end

    // Reset and initialization
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (init_units_ready === 1'b1);
    @(negedge clk);
    $display("cycle %0d: ready", cycle);

    case (test_name)
      "rmw_adjacent": test_adjacent();
      "rmw_rollover": test_rollover();
      "rmw_checks": test_checks();
      "rmw_host": test_host();
      "rmw_late": test_late();
      "rmw_random": begin
        use_subs(24);
        configure_all();
        run_random(30_000);
      end
      "rmw_random_few": begin
        use_subs(2);
        configure_all();
        sweep_permille = 150;
        run_random(30_000);
      end
      "rmw_random_many": begin
        cycle_limit = 1_000_000;
        use_subs(SUBSCRIPTIONS);
        configure_all();
        sweep_permille = 100;
        jump_permille  = 5;
        run_random(60_000);
      end
      "rmw_reset": begin
        cycle_limit = 600_000;
        use_subs(6);
        configure_all();
        reset_per_100k = 40;
        run_random(30_000);
        reset_per_100k = 0;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    finish_test();
  end

endmodule
