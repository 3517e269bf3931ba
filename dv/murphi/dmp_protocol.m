-- Subscription protocol of Durant-MAP

const
  COUNT_MAX: 7;
  COUNT_HALF: 4;
  FIRST_SQ: 0;
  CHANNEL_SIZE: 2;
  LEAD_MAX: 3;
  TAL: 2;
  GRACE: 2;
  SWEEP_DELAY: 1;
  LATE_MARGIN: 1;
  REORDER: 1;
  MAX_AGE: 1;
  GEN_MAX: 4;
  SAME_IS_EQUAL: false;

type
  count_t: 0..COUNT_MAX;
  slot_t: 0..CHANNEL_SIZE - 1;
  lead_t: 0..LEAD_MAX;
  gen_t: 0..GEN_MAX;
  age_t: 0..MAX_AGE;
  offset_t: 0..REORDER;
  remaining_t: -(GRACE + SWEEP_DELAY)..TAL;
  class_t: enum { INITIAL, NEW_EVENT, MISSED, RETRANSMISSION, DUPLICATE, STALE };
  check_t: enum { PASSES, SIMULATION_DIFFERS, CONF_REV_DIFFERS };

  -- Ghost fields count sends (back) and events (back_gen) since the frame left the publisher
  frame_t: record
    valid: boolean;
    st: count_t;
    sq: count_t;
    age: age_t;
    back: lead_t;
    back_gen: gen_t;
  end;

  subscriber_t: record
    valid: boolean;
    st: count_t;
    sq: count_t;
    armed: boolean;
    remaining: remaining_t;
    flag: boolean;
    enable: boolean;
    back: lead_t;
    back_gen: gen_t;
    same_life: boolean;
    -- Units by which the latest deadline of this arming lies past the stored one
    ghost_late: 0..REORDER;
    alarm_open: boolean;
  end;

var
  publisher_st: count_t;
  publisher_sq: count_t;
  channel: array [slot_t] of frame_t;
  subscriber: subscriber_t;

-- Counter arithmetic, wrapping from the maximum to 1
function next_count(value: count_t): count_t;
begin
  return (value = COUNT_MAX) ? 1 : value + 1;
end;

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
begin
  return distance(received, stored) >= 1 & distance(received, stored) < COUNT_HALF;
end;

-- Zero received after the maximum is the same value
function is_same(received: count_t; stored: count_t): boolean;
begin
  if SAME_IS_EQUAL then
    return received = stored;
  end;
  return distance(received, stored) = 0;
end;

function is_behind(received: count_t; stored: count_t): boolean;
begin
  return distance(received, stored) >= COUNT_HALF;
end;

-- Class table, first matching row
function classify(st: count_t; sq: count_t): class_t;
begin
  if !subscriber.valid | subscriber.flag then
    return INITIAL;
  elsif distance(st, subscriber.st) = 1 then
    return NEW_EVENT;
  elsif is_ahead(st, subscriber.st) then
    return MISSED;
  elsif is_same(st, subscriber.st) & is_ahead(sq, subscriber.sq) then
    return RETRANSMISSION;
  elsif is_same(st, subscriber.st) & is_same(sq, subscriber.sq) then
    return DUPLICATE;
  elsif is_behind(st, subscriber.st) | (is_same(st, subscriber.st) & is_behind(sq, subscriber.sq)) then
    return STALE;
  else
    error "frame matches no row of the class table";
  end;
end;

-- Records and their pairing
procedure record_alarm();
begin
  if subscriber.enable then
    assert !subscriber.alarm_open "second ALARM without a CLEAR";
    assert subscriber.remaining + subscriber.ghost_late <= 0 "ALARM before the deadline";
    subscriber.alarm_open := true;
  end;
end;

procedure record_clear();
begin
  if subscriber.enable then
    assert subscriber.alarm_open "CLEAR without an ALARM";
    subscriber.alarm_open := false;
  end;
end;

-- Ghost aging on every send and every new event
procedure age_sends();
begin
  for slot: slot_t do
    if channel[slot].valid then
      assert channel[slot].back < LEAD_MAX "frame too far behind the publisher";
      channel[slot].back := channel[slot].back + 1;
    end;
  end;
  if subscriber.valid & subscriber.back < LEAD_MAX then
    subscriber.back := subscriber.back + 1;
  end;
end;

procedure age_events();
begin
  for slot: slot_t do
    if channel[slot].valid & channel[slot].back_gen < GEN_MAX then
      channel[slot].back_gen := channel[slot].back_gen + 1;
    end;
  end;
  if subscriber.valid & subscriber.back_gen < GEN_MAX then
    subscriber.back_gen := subscriber.back_gen + 1;
  end;
end;

function comparing(): boolean;
begin
  return subscriber.valid & !subscriber.flag;
end;

-- Keep the channel packed from slot 0
procedure remove(slot: slot_t);
begin
  if slot = 0 then
    channel[0] := channel[1];
  end;
  undefine channel[CHANNEL_SIZE - 1];
  channel[CHANNEL_SIZE - 1].valid := false;
end;

-- The publisher keeps every frame in flight within the compare window
function may_send(): boolean;
begin
  return (exists slot: slot_t do !channel[slot].valid end) &
         (forall slot: slot_t do channel[slot].valid -> channel[slot].back < LEAD_MAX end) &
         (comparing() -> subscriber.back < LEAD_MAX);
end;

procedure send();
var slot: slot_t;
begin
  age_sends();
  slot := 0;
  if channel[0].valid then
    slot := 1;
  end;
  channel[slot].valid := true;
  channel[slot].st := publisher_st;
  channel[slot].sq := publisher_sq;
  channel[slot].age := 0;
  channel[slot].back := 0;
  channel[slot].back_gen := 0;
  publisher_sq := next_count(publisher_sq);
end;

startstate "empty state"
begin
  publisher_st := 1;
  publisher_sq := FIRST_SQ;
  for slot: slot_t do
    undefine channel[slot];
    channel[slot].valid := false;
  end;
  undefine subscriber;
  subscriber.valid := false;
  subscriber.armed := false;
  subscriber.flag := false;
  subscriber.enable := true;
  subscriber.alarm_open := false;
end;

startstate "empty state, supervision disabled"
begin
  publisher_st := 1;
  publisher_sq := FIRST_SQ;
  for slot: slot_t do
    undefine channel[slot];
    channel[slot].valid := false;
  end;
  undefine subscriber;
  subscriber.valid := false;
  subscriber.armed := false;
  subscriber.flag := false;
  subscriber.enable := false;
  subscriber.alarm_open := false;
end;

-- Publisher
rule "retransmit"
  may_send()
==>
begin
  send();
end;

rule "new event"
  may_send()
==>
begin
  publisher_st := next_count(publisher_st);
  publisher_sq := FIRST_SQ;
  age_events();
  send();
end;

rule "restart counters"
  forall slot: slot_t do !channel[slot].valid end
==>
begin
  publisher_st := 1;
  publisher_sq := FIRST_SQ;
  age_events();
  subscriber.same_life := false;
end;

-- Channel
ruleset slot: slot_t do

  rule "lose"
    channel[slot].valid
  ==>
  begin
    remove(slot);
  end;

  rule "duplicate"
    channel[slot].valid & !channel[1 - slot].valid
  ==>
  begin
    channel[1 - slot] := channel[slot];
  end;

  -- Deliver with T up to REORDER units before now
  ruleset offset: offset_t; check: check_t do
    rule "deliver"
      channel[slot].valid & (check != PASSES -> offset = 0)
    ==>
    var
      frame: frame_t;
      class: class_t;
      late_unit: 0..REORDER;
    begin
      frame := channel[slot];
      remove(slot);

      -- A frame that fails a check changes nothing
      if check != PASSES then
        cover "frame fails the simulation or confRev check" true;
        return;
      end;

      -- Expected class in an unbroken stream
      class := classify(frame.st, frame.sq);
      if comparing() & subscriber.same_life then
        if frame.back < subscriber.back then
          if frame.back_gen = subscriber.back_gen then
            assert class = RETRANSMISSION "newer frame of the same event not taken as a retransmission";
          elsif frame.back_gen + 1 = subscriber.back_gen then
            assert class = NEW_EVENT "next event not taken as a new event";
          else
            assert class = MISSED "later event not taken as missed events";
          end;
        elsif frame.back = subscriber.back then
          assert class = DUPLICATE "copy of the last accepted frame not taken as a duplicate";
        else
          assert class = STALE "older frame not taken as stale";
        end;
      end;

      -- INITIAL never reloads a frame older than the state
      if class = INITIAL & subscriber.valid & subscriber.same_life then
        assert frame.back <= subscriber.back "INITIAL reloaded an older frame";
      end;

      if class = INITIAL & subscriber.valid & !subscriber.same_life & !subscriber.enable then
        cover "restarted publisher accepted again with supervision disabled" true;
      end;
      if class = NEW_EVENT & frame.st = 1 then
        cover "stNum wraps to 1" true;
      end;
      if class = RETRANSMISSION & frame.sq < subscriber.sq then
        cover "sqNum wraps to 1" true;
      end;
      if class = MISSED & frame.st < subscriber.st then
        cover "missed events across the wrap" true;
      end;

      if class = DUPLICATE | class = STALE then
        return;
      end;

      -- Refresh
      if subscriber.flag then
        subscriber.flag := false;
        record_clear();
        late_unit := 0;
      elsif subscriber.armed & subscriber.remaining <= -(offset + LATE_MARGIN) then
        cover "late refresh" true;
        record_alarm();
        record_clear();
        late_unit := 0;
      elsif subscriber.armed then
        late_unit := subscriber.remaining + subscriber.ghost_late - (TAL - offset) > 0
                     ? subscriber.remaining + subscriber.ghost_late - (TAL - offset) : 0;
      else
        late_unit := 0;
      end;
      subscriber.valid := true;
      subscriber.st := frame.st;
      subscriber.sq := frame.sq;
      subscriber.armed := true;
      subscriber.remaining := TAL - offset;
      subscriber.ghost_late := late_unit;
      subscriber.back := frame.back;
      subscriber.back_gen := frame.back_gen;
      subscriber.same_life := true;
    end;
  end;

end;

-- Sweeper
rule "sweep"
  subscriber.armed & !subscriber.flag & subscriber.remaining <= -GRACE
==>
begin
  record_alarm();
  subscriber.flag := true;
  undefine subscriber.remaining;
  undefine subscriber.ghost_late;
end;

-- Time moves one 256 ns unit
rule "tick"
  !(subscriber.armed & !subscriber.flag & subscriber.remaining = -(GRACE + SWEEP_DELAY))
==>
begin
  if subscriber.armed & !subscriber.flag then
    subscriber.remaining := subscriber.remaining - 1;
  end;
  for slot: slot_t do
    if channel[1 - slot].valid & channel[1 - slot].age = MAX_AGE then
      remove(1 - slot);
    end;
  end;
  for slot: slot_t do
    if channel[slot].valid then
      channel[slot].age := channel[slot].age + 1;
    end;
  end;
end;

invariant "every set flag has its ALARM"
  subscriber.enable -> subscriber.flag = subscriber.alarm_open;

liveness "a lapsed subscription can recover"
  !subscriber.flag & subscriber.valid;

cover "lapse" subscriber.flag;
