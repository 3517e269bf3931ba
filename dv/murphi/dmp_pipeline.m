-- State pipeline of Durant-MAP

const
  NUM_SUBS: 2;
  SLOT_PERIOD: 3;
  HOST_SLOT: 2;
  PHASE_PERIOD: 6;
  COUNT_MAX: 7;
  COUNT_HALF: 4;
  EPOCHS: 3;
  GRACE: 2;
  FORWARD_DEPTH: 3;
  CANCEL_DEPTH: 3;
  MAX_RECORDS: 3;
  FRAME_PAYLOADS: 2;
  VARY_ENABLE: false;
  SWEEP_ALARM_SEEN: true;
  TOKEN_FLAG_WINS: true;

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
  end;

  writeback_t: record
    valid: boolean;
    sub: sub_t;
    word: word_t;
  end;

  sweep_t: record
    valid: boolean;
    read: read_t;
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

  -- Pipeline registers
  s4: token_t;
  s5: token_t;
  s6: writeback_t;
  s7: writeback_t;
  s8: writeback_t;
  sweep_s4: sweep_t;
  sweep_s5: sweep_t;

  -- Arrays and flags
  config_ram: array [sub_t] of config_t;
  state_ram: array [sub_t] of word_t;
  deadline_ram: array [sub_t] of word_t;
  alarm_flag: array [sub_t] of boolean;

  -- Sequential reference
  ref_config: array [sub_t] of config_t;
  ref_state: array [sub_t] of word_t;
  ref_flag: array [sub_t] of boolean;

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

function writes(depth: depth_t; sub: sub_t): boolean;
begin
  switch depth
    case 1: return s6.valid & s6.sub = sub;
    case 2: return s7.valid & s7.sub = sub;
    else return s8.valid & s8.sub = sub;
  end;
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

-- Compare what a token sees at S5 with the reference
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
  assert flag = ref_flag[token.sub] "alarm flag differs from the reference";
  if token.kind = FRAME then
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

procedure shift_time();
begin
  for sub: sub_t do
    shift_word(state_ram[sub]);
    shift_word(deadline_ram[sub]);
    shift_word(ref_state[sub]);
  end;
  shift_word(s6.word);
  shift_word(s7.word);
  shift_word(s8.word);
  if !isundefined(s4.stamp) then
    s4.stamp := older(s4.stamp);
  end;
  if !isundefined(s5.stamp) then
    s5.stamp := older(s5.stamp);
  end;
end;

-- One clock cycle with the token that enters S3
procedure clock(var incoming: token_t; advance: boolean);
var
  sweep_sub: sub_t;
  read_sub: sub_t;
  cancel: boolean;
  sweep_alarm: boolean;
  view: word_t;
  found: boolean;
  flag_seen: boolean;
  class: class_t;
  result: writeback_t;
  token_flag_write: boolean;
  token_flag_value: boolean;
  records: record_list_t;
  expected: record_list_t;
  entering: token_t;
  next_sweep: sweep_t;
  sweep_word: word_t;
begin
  records.count := 0;
  expected.count := 0;
  undefine records.entry;
  undefine expected.entry;

  -- Sweeper compare
  sweep_sub := (phase + PHASE_PERIOD - 2) % NUM_SUBS;
  sweep_alarm := false;
  if sweep_s5.valid then
    cancel := false;
    for depth: depth_t do
      if depth <= CANCEL_DEPTH & writes(depth, sweep_sub) then
        cancel := true;
      end;
    end;
    if !cancel then
      sweep_word := deadline_ram[sweep_sub];
      if sweep_s5.read = READ_COLLIDED then
        undefine sweep_word;
      end;
      assert sweep_s5.read != READ_STALE "sweeper decides on a deadline read older than a write";
      if sweep_word.armed & !alarm_flag[sweep_sub] then
        if lapsed(sweep_word.deadline) then
          sweep_alarm := true;
          if sweep_word.enable then
            add_record(records, ALARM_RECORD, true, sweep_sub);
          end;
        end;
      end;
    end;

    -- Reference sweeper acts before the token in S5
    if ref_state[sweep_sub].armed & !ref_flag[sweep_sub] then
      if lapsed(ref_state[sweep_sub].deadline) then
        ref_flag[sweep_sub] := true;
        if ref_state[sweep_sub].enable then
          add_record(expected, ALARM_RECORD, true, sweep_sub);
        end;
      end;
    end;
  end;

  -- Decide the token in S5
  undefine result;
  result.valid := false;
  token_flag_write := false;
  token_flag_value := false;
  if s5.valid then

    -- Forward the newest write-back of the same subscription
    found := false;
    for depth: depth_t do
      if !found & depth <= FORWARD_DEPTH & writes(depth, s5.sub) then
        switch depth
          case 1: view := s6.word;
          case 2: view := s7.word;
          else view := s8.word;
        end;
        found := true;
      end;
    end;
    if !found then
      view := state_ram[s5.sub];
      if s5.read = READ_COLLIDED then
        undefine view;
      end;
      assert s5.read != READ_STALE "S5 uses a state read older than a write";
    end;
    flag_seen := alarm_flag[s5.sub] | (SWEEP_ALARM_SEEN & sweep_alarm & sweep_sub = s5.sub);
    check_view(s5, view, flag_seen);

    if s5.kind = FRAME then
      class := FAILED;
      if s5.conf_rev = s5.config.conf_rev then
        class := classify(view, flag_seen, s5.st, s5.sq);
      end;
      if class = INITIAL | class = NEW_EVENT | class = MISSED | class = RETRANSMISSION then
        if flag_seen then
          token_flag_write := true;
          token_flag_value := false;
          if s5.config.enable then
            add_record(records, CLEAR_RECORD, false, s5.sub);
          end;
        elsif view.armed & late(view.deadline, s5.stamp) then
          if s5.config.enable then
            add_record(records, ALARM_RECORD, false, s5.sub);
            add_record(records, CLEAR_RECORD, false, s5.sub);
          end;
        end;
        result.valid := true;
        result.sub := s5.sub;
        result.word.valid := true;
        result.word.st := s5.st;
        result.word.sq := s5.sq;
        result.word.armed := true;
        result.word.deadline := s5.stamp;
        result.word.enable := s5.config.enable;
      end;
    elsif s5.kind = STATE_RESET | s5.clear_state then
      result.valid := true;
      result.sub := s5.sub;
      result.word.valid := false;
      result.word.armed := false;
      token_flag_write := true;
      token_flag_value := false;
    end;

    reference_token(s5, expected);
  end;

  -- Records must match the reference in count and order
  assert records.count = expected.count "record count differs from the reference";
  for index: record_index_t do
    if index < records.count then
      assert records.entry[index] = expected.entry[index] "record differs from the reference";
    end;
  end;

  -- Update the alarm flags at the end of the cycle
  if TOKEN_FLAG_WINS then
    if sweep_alarm then
      alarm_flag[sweep_sub] := true;
    end;
    if token_flag_write then
      alarm_flag[s5.sub] := token_flag_value;
    end;
  else
    if token_flag_write then
      alarm_flag[s5.sub] := token_flag_value;
    end;
    if sweep_alarm then
      alarm_flag[sweep_sub] := true;
    end;
  end;

  -- Read the arrays for the token entering S3 and for the sweeper
  -- A read that meets a write of the same word returns garbage, so the model
  -- marks it collided and any later use of that data is an error.
  entering := incoming;
  if entering.valid then
    if entering.kind = FRAME then
      entering.config := config_ram[entering.sub];
      entering.stamp := 0;
    end;
    entering.read := (s6.valid & s6.sub = entering.sub) ? READ_COLLIDED : READ_GOOD;
  end;
  read_sub := phase % NUM_SUBS;
  next_sweep.valid := true;
  next_sweep.read := (s6.valid & s6.sub = read_sub) ? READ_COLLIDED : READ_GOOD;

  -- The arrays hold a read until the next write to its word
  if s4.valid & s6.valid & s6.sub = s4.sub & s4.read = READ_GOOD then
    s4.read := READ_STALE;
  end;
  if sweep_s4.valid & s6.valid & s6.sub = (phase + PHASE_PERIOD - 1) % NUM_SUBS &
     sweep_s4.read = READ_GOOD then
    sweep_s4.read := READ_STALE;
  end;

  -- Host config write at S3
  if entering.valid & entering.kind = CONFIG_WRITE then
    config_ram[entering.sub] := entering.config;
  end;

  -- Write the arrays from S6
  if s6.valid then
    state_ram[s6.sub] := s6.word;
    undefine state_ram[s6.sub].enable;
    deadline_ram[s6.sub] := s6.word;
    undefine deadline_ram[s6.sub].st;
    undefine deadline_ram[s6.sub].sq;
    undefine deadline_ram[s6.sub].valid;
  end;

  -- Advance the pipeline
  s8 := s7;
  s7 := s6;
  s6 := result;
  s5 := s4;
  s4 := entering;
  sweep_s5 := sweep_s4;
  sweep_s4 := next_sweep;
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
  undefine sweep_s4;
  sweep_s4.valid := false;
  undefine sweep_s5;
  sweep_s5.valid := false;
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
      phase % SLOT_PERIOD != HOST_SLOT & (advance -> phase = 0)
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
    (s6.valid -> s6.sub != sub)
    ->
    state_ram[sub].valid = ref_state[sub].valid &
    state_ram[sub].armed = ref_state[sub].armed &
    (ref_state[sub].valid -> state_ram[sub].st = ref_state[sub].st &
                             state_ram[sub].sq = ref_state[sub].sq) &
    (ref_state[sub].armed -> state_ram[sub].deadline = ref_state[sub].deadline &
                             deadline_ram[sub].deadline = ref_state[sub].deadline &
                             deadline_ram[sub].enable = ref_state[sub].enable) &
    deadline_ram[sub].armed = ref_state[sub].armed &
    alarm_flag[sub] = ref_flag[sub]
  end;

-- Reachability of the interesting meetings
cover "forward from S6" s5.valid & s6.valid & s5.sub = s6.sub;
cover "forward from S8 over a garbage read" s5.valid & s8.valid & s5.sub = s8.sub &
  !(s6.valid & s6.sub = s5.sub) & !(s7.valid & s7.sub = s5.sub) & s5.read = READ_COLLIDED;
cover "sweeper read collided" sweep_s5.valid & sweep_s5.read = READ_COLLIDED;
cover "sweeper read stale" sweep_s5.valid & sweep_s5.read = READ_STALE;
cover "S5 read stale" s5.valid & s5.read = READ_STALE;
cover "alarm flag set" exists sub: sub_t do alarm_flag[sub] end;
cover "token meets sweeper alarm" s5.valid & s5.kind = FRAME & sweep_s5.valid &
  s5.sub = (phase + PHASE_PERIOD - 2) % NUM_SUBS & !alarm_flag[s5.sub] &
  !(s6.valid & s6.sub = s5.sub) & !(s7.valid & s7.sub = s5.sub) & !(s8.valid & s8.sub = s5.sub) &
  sweep_s5.read = READ_GOOD & deadline_ram[s5.sub].armed & lapsed(deadline_ram[s5.sub].deadline);
