-- State pipeline of Durant-MAP

const
  NUM_SUBS: 2;
  SLOT_PERIOD: 4;
  HOST_SLOT: 2;
  SWEEP_PERIOD: 4;
  PHASE_PERIOD: 4;
  COUNT_MAX: 7;
  COUNT_HALF: 4;
  EPOCHS: 3;
  GRACE: 2;
  FORWARD_DEPTH: 3;
  CANCEL_DEPTH: 3;
  SWEEP_FORWARD_DEPTH: 2;
  MAX_RECORDS: 3;
  FRAME_PAYLOADS: 2;
  VARY_ENABLE: false;
  SWEEP_ALARM_SEEN: true;
  EARLY_CANCEL_SEEN: true;
  FLAG_MASKED: true;

type
  sub_t: 0..NUM_SUBS - 1;
  count_t: 0..COUNT_MAX;
  epoch_t: 0..EPOCHS - 1;
  phase_t: 0..PHASE_PERIOD - 1;
  depth_t: 1..3;
  record_index_t: 0..MAX_RECORDS - 1;
  record_count_t: 0..MAX_RECORDS;

  kind_t: enum { FRAME, CONFIG_WRITE, STATE_RESET };
  class_t: enum { INITIAL, NEW_EVENT, MISSED, RETRANSMISSION, DUPLICATE, STALE, FAILED };
  record_kind_t: enum { ALARM_RECORD, CLEAR_RECORD };
  read_t: enum { READ_GOOD, READ_COLLIDED, READ_STALE };

  -- A sweeper decision, or what it would be built on when its read is bad
  decision_t: enum { DECIDE_NONE, DECIDE_RAISE, DECIDE_CORRUPT, DECIDE_STALE };

  config_t: record
    conf_rev: 0..1;
    enable: boolean;
  end;

  -- State word and deadline word share one layout
  word_t: record
    valid: boolean;
    st: count_t;
    sq: count_t;
    armed: boolean;
    deadline: epoch_t;
    enable: boolean;
  end;

  token_t: record
    valid: boolean;
    kind: kind_t;
    sub: sub_t;
    st: count_t;
    sq: count_t;
    conf_rev: 0..1;
    stamp: epoch_t;
    config: config_t;
    clear_state: boolean;
    read: read_t;
    flag: decision_t;
  end;

  writeback_t: record
    valid: boolean;
    sub: sub_t;
    word: word_t;
    flag_clear: boolean;
    record_alarm: boolean;
    record_clear: boolean;
  end;

  history_t: record
    valid: boolean;
    sub: sub_t;
  end;

  sweep_read_t: record
    valid: boolean;
    sub: sub_t;
    read: read_t;
  end;

  sweep_word_t: record
    valid: boolean;
    sub: sub_t;
    read: read_t;
    word: word_t;
    flag: boolean;
  end;

  sweep_decision_t: record
    valid: boolean;
    sub: sub_t;
    decision: decision_t;
    enable: boolean;
  end;

  record_t: record
    kind: record_kind_t;
    sweeper: boolean;
    sub: sub_t;
  end;

  record_list_t: record
    count: record_count_t;
    entry: array [record_index_t] of record_t;
  end;

var
  phase: phase_t;

  -- State stage registers
  s4: token_t;
  s5: token_t;
  s6: token_t;
  s7: writeback_t;
  s8: writeback_t;
  s9: writeback_t;
  s10: history_t;

  -- Sweeper registers, sw2 is the compare cycle
  sweep_sw1: sweep_read_t;
  sweep_sw2: sweep_word_t;
  sweep_sw3: sweep_decision_t;
  sweep_sw4: sweep_decision_t;

  -- Arrays and flags
  config_ram: array [sub_t] of config_t;
  state_ram: array [sub_t] of word_t;
  deadline_ram: array [sub_t] of word_t;
  alarm_flag: array [sub_t] of boolean;

  -- Sequential reference, and its records of the last two cycles
  ref_config: array [sub_t] of config_t;
  ref_state: array [sub_t] of word_t;
  ref_flag: array [sub_t] of boolean;
  expected_now: record_list_t;
  expected_last: record_list_t;

-- Counter arithmetic, wrapping from the maximum to 1
function distance(received: count_t; stored: count_t): count_t;
var gap: 0..2 * COUNT_MAX + 2;
begin
  gap := received + COUNT_MAX + 1 - stored;
  if received < stored then
    gap := gap - 1;
  end;
  return gap % (COUNT_MAX + 1);
end;

function is_ahead(received: count_t; stored: count_t): boolean;
var gap: count_t;
begin
  gap := distance(received, stored);
  return gap >= 1 & gap < COUNT_HALF;
end;

function classify(word: word_t; flag: boolean; st: count_t; sq: count_t): class_t;
begin
  if !word.valid | flag then
    return INITIAL;
  end;
  if distance(st, word.st) = 1 then
    return NEW_EVENT;
  end;
  if is_ahead(st, word.st) then
    return MISSED;
  end;
  if st = word.st then
    if sq = word.sq then
      return DUPLICATE;
    end;
    if is_ahead(sq, word.sq) then
      return RETRANSMISSION;
    end;
  end;
  return STALE;
end;

-- Time is kept relative to the current epoch, which is always 0
function lapsed(deadline: epoch_t): boolean;
begin
  return (EPOCHS - deadline) % EPOCHS >= GRACE;
end;

function late(deadline: epoch_t; stamp: epoch_t): boolean;
begin
  return (stamp + EPOCHS - deadline) % EPOCHS >= 1;
end;

procedure add_record(var list: record_list_t; kind: record_kind_t; sweeper: boolean; sub: sub_t);
begin
  assert list.count < MAX_RECORDS "too many records in one cycle";
  list.entry[list.count].kind := kind;
  list.entry[list.count].sweeper := sweeper;
  list.entry[list.count].sub := sub;
  list.count := list.count + 1;
end;

-- Write-back registers of the state stage, newest first
function writes(depth: depth_t; sub: sub_t): boolean;
begin
  switch depth
    case 1: return s7.valid & s7.sub = sub;
    case 2: return s8.valid & s8.sub = sub;
    else return s9.valid & s9.sub = sub;
  end;
end;

-- Supervision writes of the tokens at S5 one, two and three cycles before a
-- sweeper compare, seen two cycles after it
function wrote_before(depth: depth_t; sub: sub_t): boolean;
begin
  switch depth
    case 1: return s8.valid & s8.sub = sub;
    case 2: return s9.valid & s9.sub = sub;
    else return s10.valid & s10.sub = sub;
  end;
end;

-- Combine two flag terms, a set flag wins over an undefined one
function merge(flag: decision_t; term: decision_t): decision_t;
begin
  if flag = DECIDE_RAISE | term = DECIDE_RAISE then
    return DECIDE_RAISE;
  end;
  if term = DECIDE_CORRUPT | term = DECIDE_STALE then
    return DECIDE_CORRUPT;
  end;
  return flag;
end;

-- Apply one token atomically to the reference
procedure reference_token(var token: token_t; var list: record_list_t);
var
  word: word_t;
  class: class_t;
  config: config_t;
begin
  word := ref_state[token.sub];
  config := ref_config[token.sub];

  if token.kind = FRAME then
    class := FAILED;
    if token.conf_rev = config.conf_rev then
      class := classify(word, ref_flag[token.sub], token.st, token.sq);
    end;
    if class = INITIAL | class = NEW_EVENT | class = MISSED | class = RETRANSMISSION then
      if ref_flag[token.sub] then
        ref_flag[token.sub] := false;
        if config.enable then
          add_record(list, CLEAR_RECORD, false, token.sub);
        end;
      elsif word.armed & late(word.deadline, token.stamp) then
        if config.enable then
          add_record(list, ALARM_RECORD, false, token.sub);
          add_record(list, CLEAR_RECORD, false, token.sub);
        end;
      end;
      ref_state[token.sub].valid := true;
      ref_state[token.sub].st := token.st;
      ref_state[token.sub].sq := token.sq;
      ref_state[token.sub].armed := true;
      ref_state[token.sub].deadline := token.stamp;
      ref_state[token.sub].enable := config.enable;
    end;
  else
    if token.kind = CONFIG_WRITE then
      ref_config[token.sub] := token.config;
    end;
    if token.kind = STATE_RESET | token.clear_state then
      undefine ref_state[token.sub];
      ref_state[token.sub].valid := false;
      ref_state[token.sub].armed := false;
      ref_flag[token.sub] := false;
    end;
  end;
end;

-- Compare what a token sees at its decision with the reference
procedure check_view(var token: token_t; var word: word_t; flag: boolean);
var expected: word_t;
begin
  expected := ref_state[token.sub];
  assert word.valid = expected.valid "state_valid differs from the reference";
  if expected.valid then
    assert word.st = expected.st "stNum differs from the reference";
    assert word.sq = expected.sq "sqNum differs from the reference";
  end;
  assert word.armed = expected.armed "armed differs from the reference";
  if expected.armed then
    assert word.deadline = expected.deadline "deadline differs from the reference";
  end;
  if token.kind = FRAME then
    assert flag = ref_flag[token.sub] "alarm flag differs from the reference";
    assert token.config = ref_config[token.sub] "config differs from the reference";
  end;
end;

-- Move every stored time one epoch into the past
function older(epoch: epoch_t): epoch_t;
begin
  return (epoch + EPOCHS - 1) % EPOCHS;
end;

procedure shift_word(var word: word_t);
begin
  if !isundefined(word.deadline) then
    word.deadline := older(word.deadline);
  end;
end;

procedure shift_stamp(var token: token_t);
begin
  if !isundefined(token.stamp) then
    token.stamp := older(token.stamp);
  end;
end;

procedure shift_time();
begin
  for sub: sub_t do
    shift_word(state_ram[sub]);
    shift_word(deadline_ram[sub]);
    shift_word(ref_state[sub]);
  end;
  shift_word(s7.word);
  shift_word(s8.word);
  shift_word(s9.word);
  shift_word(sweep_sw2.word);
  shift_stamp(s4);
  shift_stamp(s5);
  shift_stamp(s6);
end;

-- One clock cycle with the token that enters S3. The token at S6 decides for
-- its S5 cycle, which is the cycle before, and the records of the sweeper and
-- of the token of the cycle before that leave the supervision unit.
procedure clock(var incoming: token_t; advance: boolean);
var
  view: word_t;
  found: boolean;
  masked: boolean;
  flag_seen: boolean;
  class: class_t;
  result: writeback_t;
  cancel: boolean;
  stale: boolean;
  confirm: boolean;
  records: record_list_t;
  expected_new: record_list_t;
  decision: decision_t;
  flag: decision_t;
  term: decision_t;
  early_cancel: boolean;
  read_index: 0..SWEEP_PERIOD - 1;
  next_read: sweep_read_t;
  next_word: sweep_word_t;
  next_decision: sweep_decision_t;
  next_history: history_t;
begin
  records.count := 0;
  expected_new.count := 0;
  undefine records.entry;
  undefine expected_new.entry;

  -- Decide the token in S6
  undefine result;
  result.valid := false;
  if s6.valid then

    -- Forward the newest write-back of the same subscription
    found := false;
    masked := false;
    for depth: depth_t do
      if depth <= FORWARD_DEPTH & writes(depth, s6.sub) then
        masked := true;
        if !found then
          switch depth
            case 1: view := s7.word;
            case 2: view := s8.word;
            else view := s9.word;
          end;
          found := true;
        end;
      end;
    end;
    if !found then
      view := state_ram[s6.sub];
      if s6.read = READ_COLLIDED then
        undefine view;
      end;
      assert s6.read != READ_STALE "S6 uses a state read older than a write";
    end;

    -- Only frames read the flag, and they ignore it after a write within the window
    flag_seen := false;
    if s6.kind = FRAME & !(FLAG_MASKED & masked) then
      assert s6.flag = DECIDE_NONE | s6.flag = DECIDE_RAISE
        "S6 uses an alarm flag built on a bad deadline read";
      flag_seen := s6.flag = DECIDE_RAISE;
    end;
    check_view(s6, view, flag_seen);

    if s6.kind = FRAME then
      class := FAILED;
      if s6.conf_rev = s6.config.conf_rev then
        class := classify(view, flag_seen, s6.st, s6.sq);
      end;
      if class = INITIAL | class = NEW_EVENT | class = MISSED | class = RETRANSMISSION then
        result.valid := true;
        result.sub := s6.sub;
        result.flag_clear := flag_seen;
        result.record_alarm := false;
        result.record_clear := false;
        if flag_seen then
          result.record_clear := s6.config.enable;
        elsif view.armed & late(view.deadline, s6.stamp) then
          result.record_alarm := s6.config.enable;
          result.record_clear := s6.config.enable;
        end;
        result.word.valid := true;
        result.word.st := s6.st;
        result.word.sq := s6.sq;
        result.word.armed := true;
        result.word.deadline := s6.stamp;
        result.word.enable := s6.config.enable;
      end;
    elsif s6.kind = STATE_RESET | s6.clear_state then
      result.valid := true;
      result.sub := s6.sub;
      result.word.valid := false;
      result.word.armed := false;
      result.flag_clear := true;
      result.record_alarm := false;
      result.record_clear := false;
    end;

    reference_token(s6, expected_now);
  end;

  -- Confirm the sweeper decision of two cycles before
  confirm := false;
  if sweep_sw4.valid then
    cancel := false;
    stale := false;
    for depth: depth_t do
      if wrote_before(depth, sweep_sw4.sub) then
        stale := true;
        if depth <= CANCEL_DEPTH then
          cancel := true;
        end;
      end;
    end;
    if !cancel then
      assert !stale & sweep_sw4.decision != DECIDE_STALE
        "sweeper decides on a deadline read older than a write";
      assert sweep_sw4.decision != DECIDE_CORRUPT "sweeper decides on a corrupted deadline read";
      if sweep_sw4.decision = DECIDE_RAISE then
        confirm := true;
        if sweep_sw4.enable then
          add_record(records, ALARM_RECORD, true, sweep_sw4.sub);
        end;
      end;
    end;
  end;

  -- Records of that cycle leave with the token's records in S7
  if s7.valid then
    if s7.record_alarm then
      add_record(records, ALARM_RECORD, false, s7.sub);
    end;
    if s7.record_clear then
      add_record(records, CLEAR_RECORD, false, s7.sub);
    end;
  end;
  assert records.count = expected_last.count "record count differs from the reference";
  for index: record_index_t do
    if index < records.count then
      assert records.entry[index] = expected_last.entry[index] "record differs from the reference";
    end;
  end;

  -- Sweeper compare of this cycle
  undefine next_decision;
  next_decision.valid := false;
  decision := DECIDE_NONE;
  if sweep_sw2.valid then
    if sweep_sw2.flag then
      decision := DECIDE_NONE;
    elsif sweep_sw2.read = READ_COLLIDED then
      decision := DECIDE_CORRUPT;
    elsif sweep_sw2.read = READ_STALE then
      decision := DECIDE_STALE;
    elsif sweep_sw2.word.armed then
      if lapsed(sweep_sw2.word.deadline) then
        decision := DECIDE_RAISE;
      end;
    end;
    next_decision.valid := true;
    next_decision.sub := sweep_sw2.sub;
    next_decision.decision := decision;
    next_decision.enable := false;
    if decision = DECIDE_RAISE then
      next_decision.enable := sweep_sw2.word.enable;
    end;

    -- Reference sweeper acts after the token of the cycle before
    if ref_state[sweep_sw2.sub].armed & !ref_flag[sweep_sw2.sub] then
      if lapsed(ref_state[sweep_sw2.sub].deadline) then
        ref_flag[sweep_sw2.sub] := true;
        if ref_state[sweep_sw2.sub].enable then
          add_record(expected_new, ALARM_RECORD, true, sweep_sw2.sub);
        end;
      end;
    end;
  end;

  -- Flag of the token in S5: the flops and the three sweeper decisions in flight
  if s5.valid then
    flag := alarm_flag[s5.sub] ? DECIDE_RAISE : DECIDE_NONE;
    if confirm & sweep_sw4.sub = s5.sub then
      flag := DECIDE_RAISE;
    end;
    if sweep_sw3.valid & sweep_sw3.sub = s5.sub then
      early_cancel := EARLY_CANCEL_SEEN & (wrote_before(1, s5.sub) | wrote_before(2, s5.sub));
      if !early_cancel then
        flag := merge(flag, sweep_sw3.decision);
      end;
    end;
    if SWEEP_ALARM_SEEN & sweep_sw2.valid & sweep_sw2.sub = s5.sub then
      flag := merge(flag, decision);
    end;
    s5.flag := flag;
  end;

  -- Update the alarm flags at the end of the cycle
  if confirm then
    alarm_flag[sweep_sw4.sub] := true;
  end;
  if s8.valid & s8.flag_clear then
    alarm_flag[s8.sub] := false;
  end;

  -- Sweeper word of the next compare, with the writes its read missed
  undefine next_word;
  next_word.valid := false;
  if sweep_sw1.valid then
    next_word.valid := true;
    next_word.sub := sweep_sw1.sub;
    next_word.read := sweep_sw1.read;
    next_word.word := deadline_ram[sweep_sw1.sub];
    if SWEEP_FORWARD_DEPTH >= 1 & s8.valid & s8.sub = sweep_sw1.sub then
      next_word.word := s8.word;
      next_word.read := READ_GOOD;
    elsif SWEEP_FORWARD_DEPTH >= 2 & s9.valid & s9.sub = sweep_sw1.sub then
      next_word.word := s9.word;
      next_word.read := READ_GOOD;
    elsif s8.valid & s8.sub = sweep_sw1.sub & next_word.read = READ_GOOD then
      next_word.read := READ_STALE;
    end;
    if next_word.read != READ_GOOD then
      undefine next_word.word;
    else
      undefine next_word.word.valid;
      undefine next_word.word.st;
      undefine next_word.word.sq;
      if !next_word.word.armed then
        undefine next_word.word.deadline;
        undefine next_word.word.enable;
      end;
    end;
    next_word.flag := alarm_flag[sweep_sw1.sub] & !(s8.valid & s8.sub = sweep_sw1.sub);
  end;

  -- Sweeper read of this cycle. A read that meets a write of the same word
  -- returns garbage.
  undefine next_read;
  next_read.valid := false;
  read_index := phase % SWEEP_PERIOD;
  if read_index < NUM_SUBS then
    next_read.valid := true;
    next_read.sub := read_index;
    next_read.read := (s8.valid & s8.sub = read_index) ? READ_COLLIDED : READ_GOOD;
  end;

  -- Config access and state read of the token in S4
  if s4.valid then
    if s4.kind = FRAME then
      s4.config := config_ram[s4.sub];
    end;
    s4.read := (s7.valid & s7.sub = s4.sub) ? READ_COLLIDED : READ_GOOD;
  end;

  -- The array holds a read until the next write to its word
  if s5.valid & s7.valid & s7.sub = s5.sub & s5.read = READ_GOOD then
    s5.read := READ_STALE;
  end;

  -- Host config write at S4
  if s4.valid & s4.kind = CONFIG_WRITE then
    config_ram[s4.sub] := s4.config;
  end;

  -- Write the state array from S7 and the deadline array from S8
  if s7.valid then
    state_ram[s7.sub] := s7.word;
    undefine state_ram[s7.sub].enable;
  end;
  if s8.valid then
    deadline_ram[s8.sub] := s8.word;
    undefine deadline_ram[s8.sub].st;
    undefine deadline_ram[s8.sub].sq;
    undefine deadline_ram[s8.sub].valid;
  end;

  -- Advance the pipeline
  undefine next_history;
  next_history.valid := s9.valid;
  if s9.valid then
    next_history.sub := s9.sub;
  end;
  s10 := next_history;
  s9 := s8;
  undefine s9.flag_clear;
  s8 := s7;
  undefine s8.record_alarm;
  undefine s8.record_clear;
  s7 := result;
  s6 := s5;
  s5 := s4;
  s4 := incoming;
  if s4.valid & s4.kind = FRAME then
    s4.stamp := 0;
  end;
  sweep_sw4 := sweep_sw3;
  sweep_sw3 := next_decision;
  sweep_sw2 := next_word;
  sweep_sw1 := next_read;
  expected_last := expected_now;
  expected_now := expected_new;
  phase := (phase + 1) % PHASE_PERIOD;
  if advance then
    shift_time();
  end;
end;

startstate "after initialization"
begin
  phase := 0;
  undefine s4;
  s4.valid := false;
  undefine s5;
  s5.valid := false;
  undefine s6;
  s6.valid := false;
  undefine s7;
  s7.valid := false;
  undefine s8;
  s8.valid := false;
  undefine s9;
  s9.valid := false;
  undefine s10;
  s10.valid := false;
  undefine sweep_sw1;
  sweep_sw1.valid := false;
  undefine sweep_sw2;
  sweep_sw2.valid := false;
  undefine sweep_sw3;
  sweep_sw3.valid := false;
  undefine sweep_sw4;
  sweep_sw4.valid := false;
  undefine expected_now;
  expected_now.count := 0;
  undefine expected_last;
  expected_last.count := 0;
  for sub: sub_t do
    config_ram[sub].conf_rev := 0;
    config_ram[sub].enable := true;
    undefine state_ram[sub];
    state_ram[sub].valid := false;
    state_ram[sub].armed := false;
    undefine deadline_ram[sub];
    deadline_ram[sub].armed := false;
    alarm_flag[sub] := false;
    ref_config[sub] := config_ram[sub];
    ref_state[sub] := state_ram[sub];
    ref_flag[sub] := false;
  end;
end;

-- Time moves only in the cycle with phase 0
ruleset advance: boolean do

  rule "idle slot"
    advance -> phase = 0
  ==>
  var token: token_t;
  begin
    undefine token;
    token.valid := false;
    clock(token, advance);
  end;

  -- Frames carry stNum 1, sqNum 0 or 1 and confRev 0
  ruleset sub: sub_t; payload: 0..FRAME_PAYLOADS - 1 do
    rule "frame"
      phase % SLOT_PERIOD < HOST_SLOT & (advance -> phase = 0)
    ==>
    var token: token_t;
    begin
      undefine token;
      token.valid := true;
      token.kind := FRAME;
      token.sub := sub;
      token.st := (payload = 2) ? 2 : 1;
      token.sq := (payload = 1) ? 1 : 0;
      token.conf_rev := 0;
      clock(token, advance);
    end;
  end;

  ruleset sub: sub_t; conf_rev: 0..1; enable: boolean; clear_state: boolean do
    rule "config write"
      phase % SLOT_PERIOD = HOST_SLOT & (advance -> phase = 0) & (VARY_ENABLE | enable)
    ==>
    var token: token_t;
    begin
      undefine token;
      token.valid := true;
      token.kind := CONFIG_WRITE;
      token.sub := sub;
      token.config.conf_rev := conf_rev;
      token.config.enable := enable;
      token.clear_state := clear_state;
      clock(token, advance);
    end;
  end;

  ruleset sub: sub_t do
    rule "state reset"
      phase % SLOT_PERIOD = HOST_SLOT & (advance -> phase = 0)
    ==>
    var token: token_t;
    begin
      undefine token;
      token.valid := true;
      token.kind := STATE_RESET;
      token.sub := sub;
      token.clear_state := true;
      clock(token, advance);
    end;
  end;

end;

-- Settled words agree with the reference
invariant "state array settles to the reference"
  forall sub: sub_t do
    (s7.valid -> s7.sub != sub)
    ->
    state_ram[sub].valid = ref_state[sub].valid &
    state_ram[sub].armed = ref_state[sub].armed &
    (ref_state[sub].valid -> state_ram[sub].st = ref_state[sub].st &
                             state_ram[sub].sq = ref_state[sub].sq) &
    (ref_state[sub].armed -> state_ram[sub].deadline = ref_state[sub].deadline)
  end;

invariant "deadline array and flags settle to the reference"
  forall sub: sub_t do
    (s7.valid -> s7.sub != sub) & (s8.valid -> s8.sub != sub) &
    (sweep_sw3.valid -> sweep_sw3.sub != sub) & (sweep_sw4.valid -> sweep_sw4.sub != sub)
    ->
    deadline_ram[sub].armed = ref_state[sub].armed &
    (ref_state[sub].armed -> deadline_ram[sub].deadline = ref_state[sub].deadline &
                             deadline_ram[sub].enable = ref_state[sub].enable) &
    alarm_flag[sub] = ref_flag[sub]
  end;

-- Reachability of the interesting meetings
cover "forward from S7" s6.valid & s7.valid & s6.sub = s7.sub;
cover "forward from S9 over a garbage read" s6.valid & s9.valid & s6.sub = s9.sub &
  !(s7.valid & s7.sub = s6.sub) & !(s8.valid & s8.sub = s6.sub) & s6.read = READ_COLLIDED;
cover "S6 read stale" s6.valid & s6.read = READ_STALE;
cover "sweeper read collided" sweep_sw1.valid & sweep_sw1.read = READ_COLLIDED;
cover "sweeper forwards from S8" sweep_sw1.valid & s8.valid & s8.sub = sweep_sw1.sub;
cover "sweeper decision cancelled" sweep_sw4.valid & sweep_sw4.decision != DECIDE_NONE &
  (wrote_before(1, sweep_sw4.sub) | wrote_before(2, sweep_sw4.sub) | wrote_before(3, sweep_sw4.sub));
cover "alarm flag set" exists sub: sub_t do alarm_flag[sub] end;
cover "token meets sweeper alarm" s6.valid & s6.kind = FRAME & sweep_sw3.valid &
  sweep_sw3.sub = s6.sub & sweep_sw3.decision = DECIDE_RAISE & !alarm_flag[s6.sub] &
  !(s7.valid & s7.sub = s6.sub) & !(s8.valid & s8.sub = s6.sub) & !(s9.valid & s9.sub = s6.sub);
cover "token meets an alarm not yet in the flops" s6.valid & s6.kind = FRAME &
  s6.flag = DECIDE_RAISE & !alarm_flag[s6.sub] &
  !(sweep_sw3.valid & sweep_sw3.sub = s6.sub);
cover "flag ignored after a write" s6.valid & s6.kind = FRAME & s6.flag != DECIDE_NONE &
  ((s7.valid & s7.sub = s6.sub) | (s8.valid & s8.sub = s6.sub) | (s9.valid & s9.sub = s6.sub));
