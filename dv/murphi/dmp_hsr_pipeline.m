-- HSR duplicate table pipeline

const
  BUCKETS: 2;
  WAYS: 2;
  KEYS: 3;
  OWN_KEY: 2;
  FRAMES: 4;
  STORE_FORWARD_FRAMES: 6;
  PERIOD: 12;
  SLOT_A_HEAD: 0;
  SLOT_B_HEAD: 2;
  SLOT_A_END: 4;
  SLOT_B_END: 6;
  SLOT_I_END: 8;
  SLOT_MAINTENANCE: 10;
  CUT_THROUGH: true;
  FORWARDING: true;
  TAKE_BACK: true;
  FREE_BY_WAY: false;
  DELIVERED_CHECKED: true;
  LATE_HEAD_IDLE: true;

type
  bucket_t: 0..BUCKETS - 1;
  way_t: 0..WAYS - 1;
  key_t: 0..KEYS - 1;
  port_t: 0..1;
  phase_t: 0..PERIOD - 1;

  kind_t: enum { HEAD_TOKEN, END_TOKEN, INTERLINK_TOKEN, SWEEP_TOKEN, READ_TOKEN };
  maintenance_t: enum { DO_SWEEP, DO_READ_0, DO_READ_1 };

  -- IN_FRAME: head token issued, tlast not yet seen
  -- RUNT: head and end descriptors pending at once
  -- HEAD_LATE: the end token issued before the head token
  port_step_t: enum { IDLE, HEAD_PENDING, IN_FRAME, END_PENDING, RUNT, HEAD_LATE };

  -- sent[p] means sent toward port p; a way with no flag set is free
  entry_t: record
    key: key_t;
    seen: array [port_t] of boolean;
    sent: array [port_t] of boolean;
    delivered: boolean;
    own: boolean;
  end;

  bucket_data_t: array [way_t] of entry_t;

  outcome_t: record
    set_seen: boolean;
    set_sent: boolean;
    inserted: boolean;
    way: way_t;
  end;

  -- good is a ghost, the engine knows it only at tlast
  port_state_t: record
    step: port_step_t;
    key: key_t;
    good: boolean;
  end;

  token_t: record
    valid: boolean;
    kind: kind_t;
    port: port_t;
    key: key_t;
    bucket: bucket_t;
    good: boolean;
    head_issued: boolean;
    late: boolean;
    read_stale: boolean;
  end;

  writeback_t: record
    valid: boolean;
    bucket: bucket_t;
    data: bucket_data_t;
  end;

  -- Ghost history of one key within the life of its entry
  ghost_t: record
    delivered: boolean;
    forwarded: array [port_t] of boolean;
    own_live: boolean;
  end;

var
  phase: phase_t;
  ram: array [bucket_t] of bucket_data_t;
  s1: token_t;
  s2: token_t;
  writeback: writeback_t;
  port: array [port_t] of port_state_t;
  head_outcome: array [port_t] of outcome_t;
  interlink_pending: boolean;
  sweep_index: bucket_t;
  last_read: boolean;

  -- Stamps, as seen by the decision stage
  expired: array [bucket_t] of array [way_t] of boolean;
  older: array [bucket_t] of way_t;

  -- Reference: every bucket as the last decision left it
  reference: array [bucket_t] of bucket_data_t;
  ghost: array [key_t] of ghost_t;
  own_sent: boolean;
  frames_left: 0..FRAMES + STORE_FORWARD_FRAMES;

-- Every key hashes to bucket 0, bucket 1 sees only the sweeper and host reads
function bucket_of(key: key_t): bucket_t;
begin
  return 0;
end;

function is_free(var entry: entry_t): boolean;
begin
  return !entry.seen[0] & !entry.seen[1] & !entry.sent[0] & !entry.sent[1] &
         !entry.delivered & !entry.own;
end;

procedure free_entry(var entry: entry_t);
begin
  undefine entry.key;
  entry.seen[0] := false;
  entry.seen[1] := false;
  entry.sent[0] := false;
  entry.sent[1] := false;
  entry.delivered := false;
  entry.own := false;
end;

function same_entry(var left: entry_t; var right: entry_t): boolean;
begin
  if is_free(left) | is_free(right) then
    return is_free(left) & is_free(right);
  end;
  return left.key = right.key & left.seen[0] = right.seen[0] & left.seen[1] = right.seen[1] &
         left.sent[0] = right.sent[0] & left.sent[1] = right.sent[1] &
         left.delivered = right.delivered & left.own = right.own;
end;

function same_bucket(var left: bucket_data_t; var right: bucket_data_t): boolean;
begin
  return forall way: way_t do same_entry(left[way], right[way]) end;
end;

procedure end_life(key: key_t);
begin
  ghost[key].delivered := false;
  ghost[key].forwarded[0] := false;
  ghost[key].forwarded[1] := false;
  ghost[key].own_live := false;
end;

-- An expired entry has already left, so only eviction ends a life here
procedure remove_way(var data: bucket_data_t; bucket: bucket_t; way: way_t);
begin
  if !is_free(data[way]) & !expired[bucket][way] then
    end_life(data[way].key);
  end;
  free_entry(data[way]);
  expired[bucket][way] := false;
end;

-- An expired entry never matches
function find(var data: bucket_data_t; bucket: bucket_t; key: key_t; var way: way_t): boolean;
begin
  for candidate: way_t do
    if !is_free(data[candidate]) & !expired[bucket][candidate] & data[candidate].key = key then
      way := candidate;
      return true;
    end;
  end;
  return false;
end;

-- Insert into the expired way of the same key, else a free way, else an
-- expired way, else the oldest
procedure insert(var data: bucket_data_t; bucket: bucket_t; key: key_t; var way: way_t);
var chosen: boolean;
begin
  chosen := false;
  for candidate: way_t do
    if !chosen & !is_free(data[candidate]) & expired[bucket][candidate] &
       data[candidate].key = key then
      way := candidate;
      chosen := true;
    end;
  end;
  for candidate: way_t do
    if !chosen & is_free(data[candidate]) then
      way := candidate;
      chosen := true;
    end;
  end;
  if !chosen & expired[bucket][older[bucket]] then
    way := older[bucket];
    chosen := true;
  end;
  for candidate: way_t do
    if !chosen & expired[bucket][candidate] then
      way := candidate;
      chosen := true;
    end;
  end;
  if !chosen then
    way := older[bucket];
    cover "live entry evicted" true;
  end;
  remove_way(data, bucket, way);
  data[way].key := key;
  older[bucket] := (way + 1) % WAYS;
end;

-- Ghost checks of one forward decision
procedure check_forward(var token: token_t; toward: port_t; forward: boolean);
begin
  if !token.good then
    return;
  end;
  if token.key = OWN_KEY then
    if ghost[token.key].own_live then
      assert !forward "own frame forwarded";
    end;
    return;
  end;
  if forward then
    assert !ghost[token.key].forwarded[toward] "frame forwarded twice in one direction";
    ghost[token.key].forwarded[toward] := true;
  else
    assert ghost[token.key].forwarded[toward] "first copy not forwarded";
  end;
end;

-- Ghost checks of one delivery decision
procedure check_delivery(var token: token_t; deliver: boolean);
begin
  if token.key = OWN_KEY then
    if ghost[token.key].own_live then
      assert !deliver "own frame delivered";
    end;
    return;
  end;
  if deliver then
    assert !ghost[token.key].delivered "frame delivered twice";
    ghost[token.key].delivered := true;
  else
    assert ghost[token.key].delivered "first copy discarded";
  end;
end;

-- Forward decision of a head token, or of an end token whose head token has not issued
procedure forward_decision(var data: bucket_data_t; var token: token_t; var outcome: outcome_t);
var
  way: way_t;
  toward: port_t;
  forward: boolean;
begin
  toward := 1 - token.port;
  forward := false;
  undefine outcome;
  outcome.set_seen := false;
  outcome.set_sent := false;
  if FREE_BY_WAY then
    outcome.inserted := false;
  end;

  if !find(data, token.bucket, token.key, way) then
    insert(data, token.bucket, token.key, way);
    forward := true;
    if FREE_BY_WAY then
      outcome.inserted := true;
    end;
  elsif data[way].own then
    forward := false;
  elsif !data[way].sent[toward] then
    forward := true;
  end;

  if forward then
    outcome.set_seen := !data[way].seen[token.port];
    outcome.set_sent := true;
    data[way].seen[token.port] := true;
    data[way].sent[toward] := true;
    if FREE_BY_WAY then
      outcome.way := way;
    end;
  end;
  check_forward(token, toward, forward);
end;

procedure take_back(var data: bucket_data_t; var token: token_t; var outcome: outcome_t);
var way: way_t;
begin
  if FREE_BY_WAY then
    if outcome.inserted then
      free_entry(data[outcome.way]);
      expired[token.bucket][outcome.way] := false;
    elsif outcome.set_sent then
      data[outcome.way].sent[1 - token.port] := false;
      if outcome.set_seen then
        data[outcome.way].seen[token.port] := false;
      end;
    end;
    return;
  end;

  -- Clear only the flags that the head token set, on the way that still holds the key
  if find(data, token.bucket, token.key, way) then
    if outcome.set_seen then
      data[way].seen[token.port] := false;
    end;
    if outcome.set_sent then
      data[way].sent[1 - token.port] := false;
    end;
    if is_free(data[way]) then
      undefine data[way].key;
      expired[token.bucket][way] := false;
    end;
  end;
end;

procedure end_decision(var data: bucket_data_t; var token: token_t);
var
  way: way_t;
  deliver: boolean;
  outcome: outcome_t;
begin
  if !token.good then
    if token.head_issued & TAKE_BACK then
      take_back(data, token, head_outcome[token.port]);
    end;
    return;
  end;

  if !token.head_issued then
    forward_decision(data, token, outcome);
  end;

  -- The entry of the head token can have left, so the end token inserts again
  deliver := false;
  if !find(data, token.bucket, token.key, way) then
    insert(data, token.bucket, token.key, way);
    deliver := true;
  elsif data[way].own then
    deliver := false;
  elsif !data[way].delivered | !DELIVERED_CHECKED then
    deliver := true;
  end;
  if !data[way].own then
    data[way].seen[token.port] := true;
    data[way].delivered := true;
  end;
  check_delivery(token, deliver);
end;

procedure interlink_decision(var data: bucket_data_t; var token: token_t);
var way: way_t;
begin
  if !find(data, token.bucket, token.key, way) then
    insert(data, token.bucket, token.key, way);
  end;
  data[way].sent[0] := true;
  data[way].sent[1] := true;
  data[way].delivered := true;
  data[way].own := true;
  ghost[token.key].own_live := true;
end;

procedure sweep_decision(var data: bucket_data_t; bucket: bucket_t);
begin
  for way: way_t do
    if !is_free(data[way]) & expired[bucket][way] then
      remove_way(data, bucket, way);
    end;
  end;
end;

-- Decision stage, in token order
procedure decide(var result: writeback_t);
var
  view: bucket_data_t;
  outcome: outcome_t;
begin
  undefine result;
  result.valid := false;
  if !s2.valid then
    return;
  end;

  -- Take the bucket from the write-back register of the token one slot ahead
  if FORWARDING & writeback.valid & writeback.bucket = s2.bucket then
    view := writeback.data;
  else
    assert !s2.read_stale "decision stage uses a bucket read older than a write";
    view := ram[s2.bucket];
  end;
  assert same_bucket(view, reference[s2.bucket]) "decision stage sees a bucket that differs from the reference";

  switch s2.kind
    case HEAD_TOKEN:
      if !s2.late | !LATE_HEAD_IDLE then
        forward_decision(view, s2, outcome);
        head_outcome[s2.port] := outcome;
      end;
      if s2.late then
        undefine head_outcome[s2.port];
      end;
    case END_TOKEN:
      end_decision(view, s2);
      undefine head_outcome[s2.port];
    case INTERLINK_TOKEN:
      interlink_decision(view, s2);
    case SWEEP_TOKEN:
      sweep_decision(view, s2.bucket);
    case READ_TOKEN:
      return;
  end;

  reference[s2.bucket] := view;
  result.valid := true;
  result.bucket := s2.bucket;
  result.data := view;
end;

-- Scheduler, one token per even cycle
procedure issue(var token: token_t; maintenance: maintenance_t);
var
  side: port_t;
  step: port_step_t;
begin
  undefine token;
  token.valid := false;

  if phase = SLOT_A_HEAD | phase = SLOT_B_HEAD | phase = SLOT_A_END | phase = SLOT_B_END then
    side := (phase = SLOT_A_HEAD | phase = SLOT_A_END) ? 0 : 1;
    step := port[side].step;
    if phase = SLOT_A_HEAD | phase = SLOT_B_HEAD then
      if step = HEAD_PENDING | step = RUNT | step = HEAD_LATE then
        token.valid := true;
        token.kind := HEAD_TOKEN;
        token.late := step = HEAD_LATE;
        switch step
          case HEAD_PENDING: step := IN_FRAME;
          case RUNT: step := END_PENDING;
          else step := IDLE;
        end;
      end;
    elsif step = END_PENDING | step = RUNT then
      token.valid := true;
      token.kind := END_TOKEN;
      token.head_issued := CUT_THROUGH & step = END_PENDING;
      step := (step = RUNT) ? HEAD_LATE : IDLE;
    end;
    if token.valid then
      token.port := side;
      token.key := port[side].key;
      token.good := port[side].good;
      token.bucket := bucket_of(token.key);
      port[side].step := step;
      if step = IDLE then
        undefine port[side].key;
        undefine port[side].good;
      end;
    end;
  elsif phase = SLOT_I_END then
    if interlink_pending then
      token.valid := true;
      token.kind := INTERLINK_TOKEN;
      token.key := OWN_KEY;
      token.bucket := bucket_of(OWN_KEY);
      interlink_pending := false;
      own_sent := true;
    end;
  elsif phase = SLOT_MAINTENANCE then
    token.valid := true;
    last_read := maintenance != DO_SWEEP;
    if maintenance = DO_SWEEP then
      token.kind := SWEEP_TOKEN;
      token.bucket := sweep_index;
      sweep_index := (sweep_index + 1) % BUCKETS;
    else
      token.kind := READ_TOKEN;
      token.bucket := (maintenance = DO_READ_0) ? 0 : 1;
    end;
  end;

  -- Read in s0, registered at s1
  if token.valid then
    token.read_stale := false;
  end;
end;

procedure clock(maintenance: maintenance_t);
var
  result: writeback_t;
  token: token_t;
begin
  -- Decide at s2 and load the write-back register
  if phase % 2 = 0 then
    decide(result);
  end;

  -- Write back at s3 on the odd cycle
  -- The model keeps no copy of the read data. A read that this write makes
  -- stale is marked, and any use of it at s2 is an error.
  if phase % 2 = 1 & writeback.valid then
    ram[writeback.bucket] := writeback.data;
    if s1.valid & s1.bucket = writeback.bucket then
      s1.read_stale := true;
    end;
  end;

  if phase % 2 = 0 then
    issue(token, maintenance);
    writeback := result;
  else
    undefine token;
    token.valid := false;
  end;

  s2 := s1;
  s1 := token;
  phase := (phase + 1) % PERIOD;
end;

startstate "table after initialization"
begin
  phase := 0;
  for bucket: bucket_t do
    for way: way_t do
      free_entry(ram[bucket][way]);
      expired[bucket][way] := false;
    end;
    older[bucket] := 0;
    reference[bucket] := ram[bucket];
  end;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  undefine writeback;
  writeback.valid := false;
  for side: port_t do
    undefine port[side];
    port[side].step := IDLE;
    undefine head_outcome[side];
  end;
  interlink_pending := false;
  sweep_index := 0;
  last_read := false;
  for key: key_t do
    end_life(key);
  end;
  own_sent := false;
  frames_left := CUT_THROUGH ? FRAMES : STORE_FORWARD_FRAMES;
end;

ruleset maintenance: maintenance_t do
  rule "clock"
    maintenance != DO_SWEEP -> phase = SLOT_MAINTENANCE & !last_read
  ==>
  begin
    clock(maintenance);
  end;
end;

-- A descriptor that appears in any odd cycle before its slot is seen the
-- same way as one that appears in the odd cycle just before it, so each kind
-- appears only there. A runt appears after the head slot of its port and
-- before the end slot, so its end token issues first. Errored frames and
-- runts come on A only, because with both ports the run takes too long.
function start_phase(side: port_t; runt: boolean): phase_t;
begin
  if side = 1 then
    return runt ? SLOT_B_END - 1 : SLOT_B_HEAD - 1;
  end;
  return runt ? SLOT_A_END - 1 : PERIOD - 1;
end;

ruleset side: port_t; key: key_t; good: boolean; runt: boolean do
  rule "frame starts"
    phase = start_phase(side, runt) & port[side].step = IDLE &
    (good & key = OWN_KEY -> own_sent) & (side = 1 -> good & !runt) & frames_left > 0 &
    (runt -> CUT_THROUGH)
  ==>
  begin
    frames_left := frames_left - 1;
    port[side].key := key;
    port[side].good := good;
    if !CUT_THROUGH then
      port[side].step := IN_FRAME;
    else
      port[side].step := runt ? RUNT : HEAD_PENDING;
    end;
  end;
end;

ruleset side: port_t do
  rule "frame ends"
    phase = ((side = 0) ? SLOT_A_END : SLOT_B_END) - 1 & port[side].step = IN_FRAME
  ==>
  begin
    port[side].step := END_PENDING;
  end;
end;

rule "interlink frame ends"
  phase = SLOT_I_END - 1 & !interlink_pending & frames_left > 0
==>
begin
  frames_left := frames_left - 1;
  interlink_pending := true;
end;

-- A stamp passes the forget time, never ahead of an older stamp in its bucket
ruleset bucket: bucket_t; way: way_t do
  rule "entry expires"
    phase = SLOT_MAINTENANCE - 1 & !is_free(reference[bucket][way]) & !expired[bucket][way] &
    (way = older[bucket] | is_free(reference[bucket][(way + 1) % WAYS]) |
     expired[bucket][(way + 1) % WAYS])
  ==>
  begin
    expired[bucket][way] := true;
    end_life(reference[bucket][way].key);
  end;
end;

invariant "table settles to the reference"
  phase % 2 = 0 -> forall bucket: bucket_t do same_bucket(ram[bucket], reference[bucket]) end;

liveness "every port can go idle"
  port[0].step = IDLE & port[1].step = IDLE & !interlink_pending;

cover "decision takes the write-back register" s2.valid & writeback.valid &
  s2.bucket = writeback.bucket & s2.kind != READ_TOKEN;
cover "end token before its head token" !CUT_THROUGH | exists side: port_t do port[side].step = HEAD_LATE end;
cover "sweep clears an entry" s2.valid & s2.kind = SWEEP_TOKEN &
  exists way: way_t do expired[s2.bucket][way] end;
