-- HSR and PRP duplicate discard

const
  REMOTE_KEYS: 1;
  OWN_KEYS: 1;
  COPY_MAX: 1;
  TAKE_BACK: true;
  FREE_IF_INSERTED: false;
  DELIVERED_CHECKED: true;
  LATE_HEAD_IDLE: true;
  END_INSERTS_AGAIN: true;

type
  key_t: 0..REMOTE_KEYS + OWN_KEYS - 1;
  port_t: scalarset(2);
  copies_t: 0..COPY_MAX;
  mode_t: enum { HSR_CUT_THROUGH, HSR_STORE_FORWARD, PRP };

  -- RUNT: head and end descriptors pending at once, either may issue first
  -- HEAD_LATE: the end token issued before its head token
  step_t: enum { IDLE, HEAD_NEXT, END_NEXT, RUNT, HEAD_LATE };

  -- sent[p] means sent toward port p; an entry with no flag set is free
  entry_t: record
    seen: array [port_t] of boolean;
    sent: array [port_t] of boolean;
    delivered: boolean;
    own: boolean;
  end;

  -- good is a ghost, the engine knows it only at tlast
  frame_t: record
    step: step_t;
    key: key_t;
    good: boolean;
    head_issued: boolean;
    set_seen: boolean;
    set_sent: boolean;
    inserted: boolean;
  end;

  -- Ghost history of one key within the life of its entry
  ghost_t: record
    in_use: boolean;
    extra: boolean;
    live: boolean;
    delivered: boolean;
    forwarded: array [port_t] of boolean;
    seen_good: array [port_t] of boolean;
  end;

var
  mode: mode_t;
  own_next: key_t;
  table: array [key_t] of entry_t;
  channel: array [port_t] of array [key_t] of copies_t;
  port: array [port_t] of frame_t;
  ghost: array [key_t] of ghost_t;

function is_own_key(key: key_t): boolean;
begin
  return key >= REMOTE_KEYS;
end;

function is_free(entry: entry_t): boolean;
begin
  return !entry.delivered & !entry.own &
         forall side: port_t do !entry.seen[side] & !entry.sent[side] end;
end;

procedure clear_entry(var entry: entry_t);
begin
  for side: port_t do
    entry.seen[side] := false;
    entry.sent[side] := false;
  end;
  entry.delivered := false;
  entry.own := false;
end;

procedure clear_frame(var frame: frame_t);
begin
  undefine frame;
  frame.step := IDLE;
end;

procedure end_life(key: key_t);
begin
  ghost[key].live := false;
  ghost[key].delivered := false;
  for side: port_t do
    ghost[key].forwarded[side] := false;
    ghost[key].seen_good[side] := false;
  end;
end;

function idle_key(key: key_t): boolean;
begin
  return forall side: port_t do channel[side][key] = 0 end;
end;

function other(side: port_t): port_t;
var result: port_t;
begin
  for candidate: port_t do
    if candidate != side then
      result := candidate;
    end;
  end;
  return result;
end;

-- Ghost checks of one forward decision
procedure check_forward(var frame: frame_t; toward: port_t; forward: boolean);
begin
  if !frame.good then
    return;
  end;
  if is_own_key(frame.key) then
    if ghost[frame.key].live then
      assert !forward "own frame forwarded";
    end;
    return;
  end;
  if forward then
    assert !ghost[frame.key].forwarded[toward] "frame forwarded twice in one direction";
    ghost[frame.key].forwarded[toward] := true;
  else
    assert ghost[frame.key].forwarded[toward] "first copy not forwarded";
  end;
end;

-- Ghost checks of one delivery decision
procedure check_delivery(var frame: frame_t; deliver: boolean);
begin
  if is_own_key(frame.key) then
    if ghost[frame.key].live then
      assert !deliver "own frame delivered";
    end;
    return;
  end;
  if deliver then
    assert !ghost[frame.key].delivered "frame delivered twice";
    ghost[frame.key].delivered := true;
  else
    assert ghost[frame.key].delivered "first copy discarded";
  end;
end;

-- HSR forward decision, made by the head token or, without cut-through, by the end token
procedure hsr_forward(var frame: frame_t; from: port_t);
var
  toward: port_t;
  entry: entry_t;
  forward: boolean;
begin
  toward := other(from);
  entry := table[frame.key];
  forward := false;
  frame.set_seen := false;
  frame.set_sent := false;
  if FREE_IF_INSERTED then
    frame.inserted := is_free(entry);
  end;

  if is_free(entry) then
    forward := true;
  elsif entry.own then
    forward := false;
  elsif !entry.sent[toward] then
    forward := true;
  end;

  if forward then
    frame.set_seen := !entry.seen[from];
    frame.set_sent := true;
    table[frame.key].seen[from] := true;
    table[frame.key].sent[toward] := true;
  end;
  check_forward(frame, toward, forward);
end;

-- HSR end token
procedure hsr_end(var frame: frame_t; from: port_t; forward_here: boolean);
var
  entry: entry_t;
  deliver: boolean;
begin
  -- Take back what the head token set
  if !frame.good then
    if frame.head_issued & TAKE_BACK then
      if FREE_IF_INSERTED & frame.inserted then
        clear_entry(table[frame.key]);
      else
        if frame.set_seen then
          table[frame.key].seen[from] := false;
        end;
        if frame.set_sent then
          table[frame.key].sent[other(from)] := false;
        end;
      end;
    end;
    return;
  end;

  if forward_here then
    hsr_forward(frame, from);
  end;

  entry := table[frame.key];
  deliver := false;
  -- The entry of the head token can have left, so the end token inserts again
  if is_free(entry) then
    if !forward_here & !END_INSERTS_AGAIN then
      error "end token misses the entry of its head token";
    end;
    deliver := true;
  elsif entry.own then
    deliver := false;
  elsif !entry.delivered | !DELIVERED_CHECKED then
    deliver := true;
  end;
  if !entry.own then
    table[frame.key].seen[from] := true;
    table[frame.key].delivered := true;
  end;
  check_delivery(frame, deliver);
end;

-- PRP end token of a frame with a valid trailer
procedure prp_end(var frame: frame_t; from: port_t);
var
  entry: entry_t;
  deliver: boolean;
  multi: boolean;
begin
  if !frame.good then
    return;
  end;
  entry := table[frame.key];
  multi := false;
  if is_free(entry) then
    deliver := true;
  elsif !entry.delivered then
    error "PRP copy meets an entry that was never delivered";
  elsif entry.seen[from] then
    deliver := !DELIVERED_CHECKED;
    multi := true;
  else
    deliver := !DELIVERED_CHECKED;
  end;
  table[frame.key].seen[from] := true;
  table[frame.key].delivered := true;

  check_delivery(frame, deliver);
  assert multi = ghost[frame.key].seen_good[from] "multi count differs from the copies on this LAN";
  ghost[frame.key].seen_good[from] := true;
end;

procedure start_frame(var frame: frame_t; key: key_t; good: boolean; runt: boolean);
begin
  undefine frame;
  frame.key := key;
  frame.good := good;
  frame.head_issued := false;
  if mode = HSR_CUT_THROUGH then
    frame.step := runt ? RUNT : HEAD_NEXT;
  else
    frame.step := END_NEXT;
  end;
end;

procedure start(selected: mode_t);
begin
  mode := selected;
  own_next := REMOTE_KEYS;
  for key: key_t do
    clear_entry(table[key]);
    for side: port_t do
      channel[side][key] := 0;
    end;
    undefine ghost[key];
    ghost[key].in_use := false;
    end_life(key);
  end;
  for side: port_t do
    clear_frame(port[side]);
  end;
end;

startstate "HSR with cut-through"
begin
  start(HSR_CUT_THROUGH);
end;

startstate "HSR store and forward"
begin
  start(HSR_STORE_FORWARD);
end;

startstate "PRP"
begin
  start(PRP);
end;

-- Remote source, one copy toward each port
ruleset key: key_t do
  rule "source sends"
    !is_own_key(key) & !ghost[key].in_use & idle_key(key)
  ==>
  begin
    ghost[key].in_use := true;
    ghost[key].extra := false;
    for side: port_t do
      channel[side][key] := 1;
    end;
  end;
end;

-- Frame from I, whose ring copies come back on A and B
rule "interlink sends"
  mode != PRP & !ghost[own_next].in_use & idle_key(own_next) & !table[own_next].own
==>
begin
  for side: port_t do
    table[own_next].sent[side] := true;
  end;
  table[own_next].delivered := true;
  table[own_next].own := true;
  ghost[own_next].in_use := true;
  ghost[own_next].extra := false;
  ghost[own_next].live := true;
  for side: port_t do
    channel[side][own_next] := 1;
  end;
  own_next := (own_next = REMOTE_KEYS + OWN_KEYS - 1) ? REMOTE_KEYS : own_next + 1;
end;

ruleset key: key_t; side: port_t do

  -- A looping frame or a repeated copy
  rule "extra copy"
    ghost[key].in_use & !ghost[key].extra & channel[side][key] < COPY_MAX
  ==>
  begin
    ghost[key].extra := true;
    channel[side][key] := channel[side][key] + 1;
  end;

  rule "lose copy"
    channel[side][key] > 0
  ==>
  begin
    channel[side][key] := channel[side][key] - 1;
  end;

  -- Take any waiting copy, so copies arrive in any order
  ruleset good: boolean; runt: boolean do
    rule "port takes a copy"
      port[side].step = IDLE & channel[side][key] > 0 & (runt -> mode = HSR_CUT_THROUGH)
    ==>
    begin
      channel[side][key] := channel[side][key] - 1;
      start_frame(port[side], key, good, runt);
    end;
  end;

  -- A bit error in the SA or SeqNr of any other frame can give it this key
  ruleset runt: boolean do
    rule "port takes a corrupted frame"
      port[side].step = IDLE & (runt -> mode = HSR_CUT_THROUGH)
    ==>
    begin
      start_frame(port[side], key, false, runt);
    end;
  end;

end;

-- The SeqNr is used again only after its entry has left the table
ruleset key: key_t do
  rule "source retires the SeqNr"
    ghost[key].in_use & idle_key(key) & is_free(table[key])
  ==>
  begin
    ghost[key].in_use := false;
    undefine ghost[key].extra;
    end_life(key);
  end;

  -- Sweep, reuse of an expired way or eviction
  rule "entry leaves the table"
    !is_free(table[key])
  ==>
  begin
    clear_entry(table[key]);
    end_life(key);
  end;
end;

ruleset side: port_t do

  rule "head token"
    port[side].step = HEAD_NEXT | port[side].step = RUNT
  ==>
  begin
    port[side].head_issued := true;
    hsr_forward(port[side], side);
    port[side].step := END_NEXT;
  end;

  rule "head token after its end token"
    port[side].step = HEAD_LATE
  ==>
  begin
    if !LATE_HEAD_IDLE then
      hsr_forward(port[side], side);
    end;
    clear_frame(port[side]);
  end;

  rule "end token"
    port[side].step = END_NEXT | port[side].step = RUNT
  ==>
  begin
    if mode = PRP then
      prp_end(port[side], side);
    else
      hsr_end(port[side], side, !port[side].head_issued);
    end;
    if port[side].step = RUNT then
      port[side].step := HEAD_LATE;
    else
      clear_frame(port[side]);
    end;
  end;

end;

liveness "every copy can be taken and every port can go idle"
  forall side: port_t do
    port[side].step = IDLE & forall key: key_t do channel[side][key] = 0 end
  end;

cover "head token forwards a frame that ends with an error" exists side: port_t do
  port[side].step = END_NEXT & port[side].head_issued & !port[side].good &
  port[side].set_sent end;
cover "own copy comes back while its entry lives" exists side: port_t do
  port[side].step != IDLE & is_own_key(port[side].key) & port[side].good & ghost[port[side].key].live end;
cover "end token before its head token" exists side: port_t do port[side].step = HEAD_LATE end;
cover "PRP copy on a LAN already seen" mode = PRP & exists key: key_t do exists side: port_t do
  ghost[key].seen_good[side] & channel[side][key] > 0 end end;
