// Functional coverage of the test plan

class dmp_coverage;
  dmp_ref_model model;

  // Sweeper outcomes
  localparam int SWEEP_ALARM_RECORD = 1;
  localparam int SWEEP_ALARM_GATED = 2;
  localparam int SWEEP_FRAME_IN_ALARM_CYCLE = 3;
  localparam int SWEEP_COMMAND_IN_ALARM_CYCLE = 4;

  // Writers of supervision state
  localparam int WRITER_FRAME = 0;
  localparam int WRITER_STATE_RESET = 1;
  localparam int WRITER_CONFIG_CLEAR = 2;

  // Refresh outcomes
  localparam int REFRESH_FLAG_SET = 0;
  localparam int REFRESH_LATE = 1;
  localparam int REFRESH_REARM = 2;
  localparam int REFRESH_FIRST_ARM = 3;

  // Counter wrap cases
  localparam int WRAP_NONE = 0;
  localparam int WRAP_ST_NEW_EVENT = 1;
  localparam int WRAP_ST_MISSED = 2;
  localparam int WRAP_ST_ZERO_SAME = 3;
  localparam int WRAP_SQ_RETRANSMISSION = 4;
  localparam int WRAP_SQ_ZERO_DUPLICATE = 5;
  localparam int WRAP_ST_STALE = 6;

  // Host command next to a frame
  localparam int NEIGHBOR_KEY_BEFORE = 0;
  localparam int NEIGHBOR_KEY_AFTER = 1;
  localparam int NEIGHBOR_SUB_BEFORE = 2;
  localparam int NEIGHBOR_SUB_AFTER = 3;

  // Queue and host events
  localparam int EVENT_QUEUE_FULL_DROP = 0;
  localparam int EVENT_POP_EMPTY = 1;
  localparam int EVENT_ILLEGAL_OPCODE = 2;
  localparam int EVENT_RESERVED_ACTION = 3;

  // Time steps
  localparam int STEP_FORWARD = 0;
  localparam int STEP_FORWARD_HALF_RANGE = 1;
  localparam int STEP_BACKWARD = 2;
  localparam longint unsigned HALF_RANGE_NS = 64'd1 << 53;

  // Verdicts as checked at the ports
  covergroup verdict_cg with function sample (
      int port, int reason, int action, bit hit, int slot_wait
  );
    port_cp: coverpoint port {bins port[] = {[0 : NUM_PORTS - 1]};}
    reason_cp: coverpoint reason {bins reason[] = {[0 : NUM_REASONS - 1]};}
    action_cp: coverpoint action {bins forward = {0}; bins drop = {1}; bins copy_to_host = {2};}
    hit_cp: coverpoint hit {bins miss = {0}; bins hit = {1};}
    slot_wait_cp: coverpoint slot_wait {bins cycles[] = {[0 : SLOT_PERIOD - 1]};}
    port_reason: cross port_cp, reason_cp;
  endgroup

  // Classification and the counter wrap
  covergroup class_cg with function sample (int reason, int wrap);
    class_cp: coverpoint reason {
      bins initial_frame = {REASON_INITIAL};
      bins new_event = {REASON_NEW_EVENT};
      bins retransmission = {REASON_RETRANSMISSION};
      bins duplicate = {REASON_DUPLICATE};
      bins stale = {REASON_STALE};
      bins missed = {REASON_MISSED};
      bins simulation = {REASON_SIMULATION};
      bins confrev = {REASON_CONFREV};
      bins ndscom = {REASON_NDSCOM};
    }
    wrap_cp: coverpoint wrap {
      bins st_new_event = {WRAP_ST_NEW_EVENT};
      bins st_missed = {WRAP_ST_MISSED};
      bins st_zero_same = {WRAP_ST_ZERO_SAME};
      bins st_stale = {WRAP_ST_STALE};
      bins sq_retransmission = {WRAP_SQ_RETRANSMISSION};
      bins sq_zero_duplicate = {WRAP_SQ_ZERO_DUPLICATE};
    }
  endgroup

  // Two frames of one subscription close together
  covergroup adjacent_cg with function sample (int distance, bit across_host);
    distance_cp: coverpoint distance {
      bins one_cycle = {1}; bins two_cycles = {2}; bins three_cycles = {3}; bins four_cycles = {4};
    }
    across_host_cp: coverpoint across_host {bins across_host_slot = {1};}
  endgroup

  // Refresh at S5
  covergroup refresh_cg with function sample (int outcome, bit enable, bit [31:0] tal);
    outcome_cp: coverpoint outcome {
      bins flag_set = {REFRESH_FLAG_SET};
      bins late = {REFRESH_LATE};
      bins rearm = {REFRESH_REARM};
      bins first_arm = {REFRESH_FIRST_ARM};
    }
    enable_cp: coverpoint enable {bins disabled = {0}; bins enabled = {1};}
    tal_cp: coverpoint tal {bins zero = {0}; bins maximum = {32'hFFFF_FFFF};}
    outcome_enable: cross outcome_cp, enable_cp;
  endgroup

  // Sweeper decisions
  covergroup sweep_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins alarm_with_record = {SWEEP_ALARM_RECORD};
      bins alarm_gated_off = {SWEEP_ALARM_GATED};
      bins frame_in_alarm_cycle = {SWEEP_FRAME_IN_ALARM_CYCLE};
      bins command_in_alarm_cycle = {SWEEP_COMMAND_IN_ALARM_CYCLE};
    }
  endgroup

  // Sweeper decisions cancelled by a recent write
  covergroup cancel_cg with function sample (int offset, int writer);
    offset_cp: coverpoint offset {
      bins at_c_minus_1 = {1}; bins at_c_minus_2 = {2}; bins at_c_minus_3 = {3};
    }
    writer_cp: coverpoint writer {
      bins frame = {WRITER_FRAME};
      bins state_reset = {WRITER_STATE_RESET};
      bins config_clear = {WRITER_CONFIG_CLEAR};
    }
    offset_writer: cross offset_cp, writer_cp;
  endgroup

  // Table commands at S5
  covergroup command_cg with function sample (int opcode, int config_clear, int slot_wait);
    opcode_cp: coverpoint opcode {
      bins entry_write = {OP_ENTRY_WRITE};
      bins entry_read = {OP_ENTRY_READ};
      bins stash_write = {OP_STASH_WRITE};
      bins stash_read = {OP_STASH_READ};
      bins lookup = {OP_LOOKUP};
      bins config_write = {OP_CONFIG_WRITE};
      bins config_read = {OP_CONFIG_READ};
      bins state_read = {OP_STATE_READ};
      bins state_reset = {OP_STATE_RESET};
    }
    config_clear_cp: coverpoint config_clear {bins without_clear = {1}; bins with_clear = {2};}
    slot_wait_cp: coverpoint slot_wait {bins cycles[] = {[0 : SLOT_PERIOD - 1]};}
  endgroup

  // Host command one slot from a frame of the same key or subscription
  covergroup neighbor_cg with function sample (int neighbor);
    neighbor_cp: coverpoint neighbor {
      bins key_frame_before = {NEIGHBOR_KEY_BEFORE};
      bins key_frame_after = {NEIGHBOR_KEY_AFTER};
      bins sub_frame_before = {NEIGHBOR_SUB_BEFORE};
      bins sub_frame_after = {NEIGHBOR_SUB_AFTER};
    }
  endgroup

  // Queue, register and action events
  covergroup event_cg with function sample (int event_kind);
    event_cp: coverpoint event_kind {
      bins queue_full_drop = {EVENT_QUEUE_FULL_DROP};
      bins pop_empty = {EVENT_POP_EMPTY};
      bins illegal_opcode = {EVENT_ILLEGAL_OPCODE};
      bins reserved_action = {EVENT_RESERVED_ACTION};
    }
  endgroup

  // Interrupt sources seen on irq with their enables
  covergroup irq_cg with function sample (int source);
    source_cp: coverpoint source {
      bins queue_level = {INT_QUEUE_LEVEL};
      bins queue_age = {INT_QUEUE_AGE};
      bins queue_overflow = {INT_QUEUE_OVERFLOW};
      bins cmd_done = {INT_CMD_DONE};
      bins tap_overrun = {INT_TAP_OVERRUN};
    }
  endgroup

  // Tap-rule overruns
  covergroup overrun_cg with function sample (int port);
    port_cp: coverpoint port {bins port[] = {[0 : NUM_PORTS - 1]};}
  endgroup

  // Reset with work in flight
  covergroup reset_cg with function sample (bit frames, bit command, bit records);
    frames_cp: coverpoint frames {bins frames_in_flight = {1};}
    command_cp: coverpoint command {bins command_pending = {1};}
    records_cp: coverpoint records {bins records_queued = {1};}
  endgroup

  // Time of day
  covergroup time_cg with function sample (int step);
    step_cp: coverpoint step {
      bins forward = {STEP_FORWARD};
      bins forward_past_half_range = {STEP_FORWARD_HALF_RANGE};
      bins backward = {STEP_BACKWARD};
    }
  endgroup

  // Seen before the step of this cycle
  bit have_token;
  token_t token;
  int token_sub;
  key_t token_key;
  sub_state_t token_state;
  bit token_enable;
  int sweep_sub;
  bit sweep_raise;
  bit sweep_record;
  int records_before;
  int decided_before;
  int overruns_before;

  // Last supervision write of each subscription
  longint write_cycle[NUM_SUBS];
  int write_kind[NUM_SUBS];
  sub_state_t state_before_write[NUM_SUBS];

  // Recent frames and commands
  longint frame_s0[NUM_SUBS];
  int frame_port[NUM_SUBS];
  longint last_frame_s0;
  bit last_frame_parsed;
  key_t last_frame_key;
  bit last_frame_hit;
  int last_frame_sub;
  longint last_command_s0;
  int last_command_opcode;
  key_t last_command_key;
  int last_command_sub;

  function new(dmp_ref_model model);
    this.model = model;
    verdict_cg = new();
    class_cg = new();
    adjacent_cg = new();
    refresh_cg = new();
    sweep_cg = new();
    cancel_cg = new();
    command_cg = new();
    neighbor_cg = new();
    event_cg = new();
    irq_cg = new();
    overrun_cg = new();
    reset_cg = new();
    time_cg = new();
    forget();
  endfunction

  // Forget frames and writes from before a reset
  function void forget();
    for (int s = 0; s < NUM_SUBS; s++) begin
      write_cycle[s] = -1000;
      frame_s0[s] = -1000;
    end
    last_frame_s0   = -1000;
    last_command_s0 = -1000;
  endfunction

  function bit key_command(int opcode);
    return opcode inside {OP_ENTRY_WRITE, OP_STASH_WRITE, OP_LOOKUP};
  endfunction

  function bit sub_command(int opcode);
    return opcode inside {OP_CONFIG_WRITE, OP_CONFIG_READ, OP_STATE_READ, OP_STATE_RESET};
  endfunction

  function bit lapsed(sub_state_t state, longint unsigned tod);
    return state.armed && !state.alarm &&
        units_at_least(now_units(tod), state.deadline + 46'(GRACE_UNITS));
  endfunction

  // Sample a verdict as it is compared at its port
  function void verdict_checked(verdict_t verdict);
    int slot_wait = int'(verdict.s5 - verdict.t0) - S0_TO_S5 - TLAST_TO_S0;
    verdict_cg.sample(verdict.port, verdict.reason, int'(verdict.action), verdict.hit, slot_wait);
  endfunction

  // Sample what only the state before the model step shows
  function void before_step(longint c, observation_t obs);
    bit access = obs.psel && obs.penable && obs.pready;
    have_token = 1'b0;
    sweep_raise = 1'b0;
    sweep_record = 1'b0;
    records_before = model.records.size();
    decided_before = model.decide_index;
    overruns_before = model.frames_overrun;

    // Catch a reset in mid-traffic
    if (!obs.rst_n) begin
      if (!model.in_reset && model.ready_seen) begin
        bit frames = 1'b0;
        foreach (model.tokens[s5]) frames |= !model.tokens[s5].is_command;
        for (int p = 0; p < NUM_PORTS; p++) begin
          frames |= model.port_pending[p].size() != 0 || model.port_in_frame[p];
        end
        reset_cg.sample(frames, model.cmd_pending, model.queue_level != 0);
      end
      forget();
      return;
    end
    if (model.in_reset || !model.ready_seen) return;

    // Catch a pop of an empty queue and an illegal opcode
    if (access && obs.pwrite) begin
      bit [31:0] command = model.merge(model.cmd_value, obs.pwdata, obs.pstrb, 32'h10F);
      bit idle = model.busy_at(c, 1) == 0;
      if (obs.paddr == REG_QUEUE_POP && model.queue_level == 0 && model.queue_stable(c))
        event_cg.sample(EVENT_POP_EMPTY);
      if (obs.paddr == REG_CMD && obs.pslverr && idle && command[3:0] inside {0, [10 : 15]})
        event_cg.sample(EVENT_ILLEGAL_OPCODE);
    end

    // Work out the sweeper decision on the state it sees
    if (c - model.c_ready >= longint'(SWEEP_DELAY)) begin
      sub_state_t state;
      longint gap;
      bit lapsed_now;
      bit lapsed_before;
      sweep_sub = int'((c - model.c_ready - longint'(SWEEP_DELAY)) % longint'(NUM_SUBS));
      state = model.states[sweep_sub];
      gap = c - model.last_sup_write[sweep_sub];
      lapsed_now = lapsed(state, obs.tod_ns);
      lapsed_before = lapsed(state_before_write[sweep_sub], obs.tod_ns);
      if (gap >= 1 && gap <= 3) begin
        if (write_cycle[sweep_sub] == model.last_sup_write[sweep_sub] &&
            (lapsed_now || lapsed_before))
          cancel_cg.sample(int'(gap), write_kind[sweep_sub]);
      end else if (lapsed_now) begin
        sweep_raise  = 1'b1;
        sweep_record = state.sup_stored;
        sweep_cg.sample(state.sup_stored ? SWEEP_ALARM_RECORD : SWEEP_ALARM_GATED);
      end
    end

    // Find the subscription of the token at S5
    if (!model.tokens.exists(c)) return;
    have_token = 1'b1;
    token = model.tokens[c];
    token_sub = 0;
    if (token.is_command) begin
      token_sub = int'(model.cmd_sub_id[9:0]);
      token_key = {
        model.cmd_key_da_hi[15:0],
        model.cmd_key_da_lo,
        model.cmd_key_vid_appid[27:16],
        model.cmd_key_vid_appid[15:0]
      };
    end else if (token.fields.reason == PARSE_OK) begin
      bit in_stash;
      int way;
      int bucket;
      int slot;
      int stash_index;
      entry_t entry;
      token_key = make_key(token.fields.da, token.fields.vid, token.fields.appid);
      void'(model.lookup(token_key, in_stash, way, bucket, slot, stash_index, entry));
      token_sub = int'(entry.sub_id);
    end

    // Keep the state it will see, with an ALARM the sweeper raises first
    token_state = model.states[token_sub];
    if (sweep_raise && sweep_sub == token_sub) token_state.alarm = 1'b1;
    token_enable = model.configs[token_sub].sup_enable;
  endfunction

  // Sample the outcomes of the model step
  function void after_step(longint c, observation_t obs);
    int sweeper_records;
    if (!obs.rst_n || !model.ready_seen) return;
    if (have_token) begin
      if (token.is_command) command_done(c);
      else frame_done(c);
    end

    // Count dropped records and compare the sweeper record with the decision above
    for (int k = decided_before; k < model.decide_index; k++)
    if (model.records[k].dropped) event_cg.sample(EVENT_QUEUE_FULL_DROP);
    sweeper_records = 0;
    for (int k = records_before; k < model.records.size(); k++)
    if (model.records[k].source == SOURCE_SWEEPER) sweeper_records++;
    if (sweeper_records != int'(sweep_raise && sweep_record))
      dmp_report::error(c, $sformatf(
                        "coverage: %0d sweeper records in the model, %0d expected for sub %0d",
                        sweeper_records,
                        sweep_raise && sweep_record,
                        sweep_sub
                        ));

    // Find the ports whose frame broke the tap rule
    if (model.frames_overrun != overruns_before) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (obs.tap_tvalid[p] && obs.tap_tlast[p] && model.port_accepted[p] &&
            model.port_last_t0[p] != c)
          overrun_cg.sample(p);
      end
    end

    // Name the enabled sources behind a high irq
    if (obs.irq) begin
      bit [31:0] value;
      bit [31:0] known;
      model.int_status_at(c, value, known);
      for (int i = 0; i <= INT_TAP_OVERRUN; i++) begin
        if (value[i] && known[i] && model.int_enable[i]) irq_cg.sample(i);
      end
    end

    // Sort time steps by direction and size
    if (model.last_time_step == c && c > model.c_ready) begin
      if (obs.tod_ns < model.tod_previous) time_cg.sample(STEP_BACKWARD);
      else if (obs.tod_ns - model.tod_previous >= HALF_RANGE_NS)
        time_cg.sample(STEP_FORWARD_HALF_RANGE);
      else time_cg.sample(STEP_FORWARD);
    end
  endfunction

  // Counter wrap case of a classified frame
  function int wrap_case(int reason, frame_fields_t fields, sub_state_t state);
    bit st_max = state.st_num == 32'hFFFF_FFFF;
    bit sq_max = state.sq_num == 32'hFFFF_FFFF;
    case (reason)
      REASON_NEW_EVENT: if (fields.st_num < state.st_num) return WRAP_ST_NEW_EVENT;
      REASON_MISSED: if (fields.st_num < state.st_num) return WRAP_ST_MISSED;
      REASON_RETRANSMISSION: begin
        if (fields.st_num == 0 && st_max) return WRAP_ST_ZERO_SAME;
        if (fields.sq_num < state.sq_num) return WRAP_SQ_RETRANSMISSION;
      end
      REASON_DUPLICATE: begin
        if (fields.st_num == 0 && st_max) return WRAP_ST_ZERO_SAME;
        if (fields.sq_num == 0 && sq_max) return WRAP_SQ_ZERO_DUPLICATE;
      end
      REASON_STALE: begin
        if (fields.st_num == 0 && st_max) return WRAP_ST_ZERO_SAME;
        if (fields.st_num > state.st_num) return WRAP_ST_STALE;
      end
      default: ;
    endcase
    return WRAP_NONE;
  endfunction

  // Sample a frame token after its S5 cycle
  function void frame_done(longint c);
    verdict_t verdict;
    int reason;
    int outcome;
    int distance;
    bit [1:0] configured;
    bit late;
    if (!model.verdicts.exists(token.verdict_id)) return;
    verdict = model.verdicts[token.verdict_id];
    reason  = verdict.reason;

    // Catch the reserved action code
    if (reason < 16) configured = model.action_0[2*reason+:2];
    else configured = model.action_1[2*(reason-16)+:2];
    if (configured == 2'd3) event_cg.sample(EVENT_RESERVED_ACTION);

    if (verdict.hit) begin
      class_cg.sample(reason, reason == REASON_INITIAL ? WRAP_NONE : wrap_case(
                      reason, token.fields, token_state));

      // Pair with the previous frame of this subscription
      distance = int'(token.s0 - frame_s0[token_sub]);
      if (distance >= 1 && distance <= 4)
        adjacent_cg.sample(distance, frame_port[token_sub] + distance >= SLOT_PERIOD);
      frame_s0[token_sub]   = token.s0;
      frame_port[token_sub] = token.port;

      if (sweep_raise && sweep_sub == token_sub && reason <= REASON_MISSED)
        sweep_cg.sample(SWEEP_FRAME_IN_ALARM_CYCLE);

      // Sort the refresh by outcome
      if (reason inside {REASON_INITIAL, REASON_NEW_EVENT, REASON_RETRANSMISSION, REASON_MISSED})
      begin
        late = units_at_least(now_units(token.timestamp), token_state.deadline + 46'(LATE_UNITS));
        if (token_state.alarm) outcome = REFRESH_FLAG_SET;
        else if (!token_state.armed) outcome = REFRESH_FIRST_ARM;
        else if (late) outcome = REFRESH_LATE;
        else outcome = REFRESH_REARM;
        refresh_cg.sample(outcome, token_enable, token.fields.tal);
      end
      if (model.last_sup_write[token_sub] == c) note_write(token_sub, c, WRITER_FRAME);
    end

    // Pair with a host command one slot earlier
    if (last_command_s0 == token.s0 - 1) begin
      if (key_command(
              last_command_opcode
          ) && token.fields.reason == PARSE_OK && token_key == last_command_key)
        neighbor_cg.sample(NEIGHBOR_KEY_AFTER);
      if (sub_command(last_command_opcode) && verdict.hit && token_sub == last_command_sub)
        neighbor_cg.sample(NEIGHBOR_SUB_AFTER);
    end
    last_frame_s0 = token.s0;
    last_frame_parsed = token.fields.reason == PARSE_OK;
    last_frame_key = token_key;
    last_frame_hit = verdict.hit;
    last_frame_sub = token_sub;
  endfunction

  // Sample a command token after its S5 cycle
  function void command_done(longint c);
    int opcode = token.opcode;
    int config_clear = opcode == OP_CONFIG_WRITE ? 1 + int'(token.clear_state) : 0;
    bit writes = opcode == OP_STATE_RESET || config_clear == 2;
    command_cg.sample(opcode, config_clear, int'(token.s0 - token.access_cycle - ACCESS_TO_S0));
    if (writes && sweep_raise && sweep_sub == token_sub)
      sweep_cg.sample(SWEEP_COMMAND_IN_ALARM_CYCLE);
    if (writes && model.last_sup_write[token_sub] == c)
      note_write(token_sub, c, opcode == OP_STATE_RESET ? WRITER_STATE_RESET : WRITER_CONFIG_CLEAR);

    // Pair with a frame one slot earlier
    if (last_frame_s0 == token.s0 - 1) begin
      if (key_command(opcode) && last_frame_parsed && last_frame_key == token_key)
        neighbor_cg.sample(NEIGHBOR_KEY_BEFORE);
      if (sub_command(opcode) && last_frame_hit && last_frame_sub == token_sub)
        neighbor_cg.sample(NEIGHBOR_SUB_BEFORE);
    end
    last_command_s0 = token.s0;
    last_command_opcode = opcode;
    last_command_key = token_key;
    last_command_sub = token_sub;
  endfunction

  function void note_write(int sub, longint c, int kind);
    write_cycle[sub] = c;
    write_kind[sub] = kind;
    state_before_write[sub] = token_state;
  endfunction
endclass
