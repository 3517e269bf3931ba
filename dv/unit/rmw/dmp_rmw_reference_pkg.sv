// Sequential reference of the state stage

package dmp_rmw_reference_pkg;
  import dmp_pkg::*;

  typedef struct {
    bit                verdict_valid;
    dmp_frame_result_t verdict;
    bit                update_valid;
    bit                update_disarm;
    dmp_sup_update_t   update;
    bit                flag_needed;
    int unsigned       flag_sub;
    bit                host_valid;
    dmp_host_result_t  host;
  } dmp_rmw_expect_t;

  class dmp_rmw_reference;
    int unsigned        subscriptions;
    bit          [31:0] st_num        [];
    bit          [31:0] sq_num        [];
    bit                 state_valid   [];
    bit                 armed         [];
    bit          [45:0] deadline      [];
    bit                 alarm         [];
    dmp_config_t        config_word   [];
    bit                 config_written[];

    function new(int unsigned subscriptions);
      this.subscriptions = subscriptions;
      st_num = new[subscriptions];
      sq_num = new[subscriptions];
      state_valid = new[subscriptions];
      armed = new[subscriptions];
      deadline = new[subscriptions];
      alarm = new[subscriptions];
      config_word = new[subscriptions];
      config_written = new[subscriptions];
      clear_states();
    endfunction

    // Initialization pass, config words survive it
    function void clear_states();
      for (int sub = 0; sub < subscriptions; sub++) begin
        st_num[sub] = 0;
        sq_num[sub] = 0;
        state_valid[sub] = 0;
        armed[sub] = 0;
        deadline[sub] = 0;
        alarm[sub] = 0;
      end
    endfunction

    function void sweeper_alarm(int unsigned sub);
      alarm[sub] = 1;
    endfunction

    // Counter distance with the wrap from all ones to one
    static function bit [31:0] distance(bit [31:0] received, bit [31:0] stored);
      longint unsigned wide;
      wide = 64'h1_0000_0000 + longint'(received) - longint'(stored);
      if (received < stored) wide = wide - 1;
      return wide[31:0];
    endfunction

    static function bit is_ahead(bit [31:0] value);
      return value != 0 && value < 32'h8000_0000;
    endfunction

    // Deadline in 256 ns units, rounded up
    static function bit [45:0] deadline_units(bit [63:0] timestamp, bit [51:0] tal_ns);
      bit [63:0] sum;
      bit [64:0] rounded;
      sum = timestamp + {12'h000, tal_ns};
      rounded = ({1'b0, sum} + 65'd255) >> 8;
      return rounded[45:0];
    endfunction

    // Late when now is at least the deadline plus one unit
    static function bit is_late(bit [63:0] timestamp, bit [45:0] stored_deadline);
      bit [45:0] now_units;
      bit [45:0] margin;
      now_units = timestamp[53:8];
      margin = now_units - stored_deadline - 46'd1;
      return margin < 46'h2000_0000_0000;
    endfunction

    function dmp_state_t state_word(int unsigned sub);
      dmp_state_t word;
      word.st_num = st_num[sub];
      word.sq_num = sq_num[sub];
      word.state_valid = state_valid[sub];
      word.armed = armed[sub];
      word.deadline = deadline[sub];
      return word;
    endfunction

    // State reset, also done by a config write with its clear option
    function void reset_state(int unsigned sub, logic [SUB_W-1:0] sub_id,
                              ref dmp_rmw_expect_t expect_item);
      state_valid[sub] = 0;
      armed[sub] = 0;
      alarm[sub] = 0;
      expect_item.update_valid = 1;
      expect_item.update_disarm = 1;
      expect_item.update.write_deadline = 1;
      expect_item.update.deadline_word.armed = 0;
      expect_item.update.flag_clear = 1;
      expect_item.update.sub_id = sub_id;
    endfunction

    function dmp_rmw_expect_t apply(dmp_match_token_t item);
      dmp_rmw_expect_t expect_item;
      expect_item = '{default: 0};
      if (!item.token.valid) return expect_item;
      if (item.token.host) apply_host(item, expect_item);
      else apply_frame(item, expect_item);
      return expect_item;
    endfunction

    function void apply_host(dmp_match_token_t item, ref dmp_rmw_expect_t expect_item);
      dmp_host_cmd_t command;
      int unsigned   sub;
      command = item.token.cmd;
      sub = int'(command.sub_id) % subscriptions;
      expect_item.host_valid = 1;
      expect_item.host = '0;
      expect_item.host.opcode = command.opcode;
      case (command.opcode)
        CMD_CONFIG_WRITE: begin
          config_word[sub] = command.config_word;
          config_written[sub] = 1;
          if (command.clear_state) reset_state(sub, command.sub_id, expect_item);
        end
        CMD_CONFIG_READ: expect_item.host.config_word = config_word[sub];
        CMD_STATE_READ: begin
          expect_item.flag_needed = 1;
          expect_item.flag_sub = sub;
          expect_item.host.state = state_word(sub);
          expect_item.host.alarm_flag = alarm[sub];
        end
        CMD_STATE_RESET: reset_state(sub, command.sub_id, expect_item);
        default: expect_item.host.table_result = item.table_result;
      endcase
    endfunction

    function void apply_frame(dmp_match_token_t item, ref dmp_rmw_expect_t expect_item);
      dmp_desc_t descriptor;
      int unsigned sub;
      dmp_reason_e reason;
      bit refresh;
      bit load_st;
      bit flag_seen;
      bit [31:0] st_distance;
      bit [31:0] sq_distance;
      bit late;
      bit enable;
      bit [45:0] new_deadline;

      descriptor = item.token.desc;
      expect_item.verdict_valid = 1;
      expect_item.verdict.port = item.token.port;
      expect_item.verdict.slot_wait = item.token.slot_wait;
      expect_item.verdict.timestamp = descriptor.timestamp;
      expect_item.verdict.hit = 0;
      expect_item.verdict.sub_id = 0;

      // Parser and table outcomes come first
      if (!descriptor.goose_ok) begin
        expect_item.verdict.reason = descriptor.parse_reason;
        return;
      end
      if (!item.hit) begin
        expect_item.verdict.reason = REASON_UNMATCHED;
        return;
      end

      sub = int'(item.sub_id) % subscriptions;
      expect_item.verdict.hit = 1;
      expect_item.verdict.sub_id = item.sub_id;

      // Checks against the config
      if (descriptor.simulation != config_word[sub].sim_mode) begin
        expect_item.verdict.reason = REASON_SIMULATION;
        return;
      end
      if (descriptor.conf_rev != config_word[sub].conf_rev) begin
        expect_item.verdict.reason = REASON_CONFREV;
        return;
      end
      if (descriptor.nds_com) begin
        expect_item.verdict.reason = REASON_NDSCOM;
        return;
      end

      // Classify
      expect_item.flag_needed = 1;
      expect_item.flag_sub = sub;
      flag_seen = alarm[sub];
      st_distance = distance(descriptor.st_num, st_num[sub]);
      sq_distance = distance(descriptor.sq_num, sq_num[sub]);
      refresh = 1;
      load_st = 1;
      if (!state_valid[sub] || flag_seen) reason = REASON_INITIAL;
      else if (st_distance == 1) reason = REASON_NEW_EVENT;
      else if (is_ahead(st_distance)) reason = REASON_MISSED;
      else if (st_distance == 0 && is_ahead(sq_distance)) begin
        reason  = REASON_RETRANSMISSION;
        load_st = 0;
      end else if (st_distance == 0 && sq_distance == 0) begin
        reason  = REASON_DUPLICATE;
        refresh = 0;
      end else begin
        reason  = REASON_STALE;
        refresh = 0;
      end
      expect_item.verdict.reason = reason;
      if (!refresh) return;

      // Supervision at the refresh
      enable = config_word[sub].sup_enable;
      late = !flag_seen && armed[sub] && is_late(descriptor.timestamp, deadline[sub]);
      new_deadline = deadline_units(descriptor.timestamp, descriptor.tal_ns);
      expect_item.update_valid = 1;
      expect_item.update.write_deadline = 1;
      expect_item.update.deadline_word.sup_enable = enable;
      expect_item.update.deadline_word.armed = 1;
      expect_item.update.deadline_word.deadline = new_deadline;
      expect_item.update.flag_clear = flag_seen;
      expect_item.update.record_alarm = late && enable;
      expect_item.update.record_clear = (late || flag_seen) && enable;
      expect_item.update.sub_id = item.sub_id;

      // Write back
      if (load_st) st_num[sub] = descriptor.st_num;
      sq_num[sub] = descriptor.sq_num;
      state_valid[sub] = 1;
      armed[sub] = 1;
      deadline[sub] = new_deadline;
      alarm[sub] = 0;
    endfunction

  endclass

endpackage
