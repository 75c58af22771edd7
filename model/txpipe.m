const
  SEQ_MOD: 8;          -- sequence numbers wrap here
  DEPTH: 4;            -- replay buffer entries, indexed by seq % DEPTH
  CAL: 14;             -- cycles from a calendar grant to the first beat of its flit
  CHECK: 3;            -- cycles to check the NAK-carrying flit
  T_REPLAY: 24;        -- cycles from a NAK to the first replayed beat

type
  seq_t: 0..SEQ_MOD-1;
  index_t: 0..DEPTH-1;
  depth_t: 0..DEPTH;

var
  -- calendar, start[i] means a new flit starts i cycles from now
  start: array[0..CAL] of boolean;
  scheduled: depth_t;
  stopped: boolean;
  stop_line: array[0..CHECK-1] of boolean;

  -- replay buffer
  oldest: seq_t;
  next: seq_t;
  unacked: depth_t;
  held: array[index_t] of boolean;
  held_seq: array[index_t] of seq_t;   -- ghost, seq last written into the entry

  -- output and replay engine
  busy: boolean;                        -- second beat of a flit goes out this cycle
  due: array[0..T_REPLAY] of boolean;   -- a replay starts i cycles from now
  replaying: boolean;
  replay_next: seq_t;
  replay_left: depth_t;

-- HELPERS

function seq_add(a: seq_t; b: 0..SEQ_MOD): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function calendar_empty(): boolean;
begin
  return forall i: 0..CAL do !start[i] end;
end;

function replay_due(): boolean;
begin
  return exists i: 0..T_REPLAY do due[i] end;
end;

function replays_due(): 0..T_REPLAY+1;
var n: 0..T_REPLAY+1;
begin
  n := 0;
  for i: 0..T_REPLAY do
    if due[i] then
      n := n + 1;
    endif;
  end;
  return n;
end;

function scheduled_in_calendar(): depth_t;
var n: depth_t;
begin
  n := 0;
  for i: 0..CAL do
    if start[i] then
      n := n + 1;
    endif;
  end;
  return n;
end;

procedure end_replay();
begin
  replaying := false;
  undefine replay_next;
  undefine replay_left;
end;

-- The replay buffer is read when a replayed flit is launched and written when
-- a new flit is launched, so one launch is one access.
procedure launch_replayed();
begin
  assert !busy & !start[0] "replay overlaps another flit";
  assert held_seq[replay_next % DEPTH] = replay_next "replayed entry was overwritten";
  busy := true;
  replay_next := seq_add(replay_next, 1);
  replay_left := replay_left - 1;
  if replay_left = 0 then
    end_replay();
  endif;
end;

startstate
begin
  for i: 0..CAL do
    start[i] := false;
  end;
  scheduled := 0;
  stopped := false;
  for i: 0..CHECK-1 do
    stop_line[i] := false;
  end;
  oldest := 0;
  next := 0;
  unacked := 0;
  for i: index_t do
    held[i] := false;
    undefine held_seq[i];
  end;
  busy := false;
  for i: 0..T_REPLAY do
    due[i] := false;
  end;
  replaying := false;
  undefine replay_next;
  undefine replay_left;
end;

-- CYCLE

ruleset acked: depth_t; nak: boolean; grant: boolean; idle: boolean do
  rule "cycle"
    acked <= unacked
  ==>
  begin
    -- ack
    for i: 0..DEPTH-1 do
      if i < acked then
        held[seq_add(oldest, i) % DEPTH] := false;
      endif;
    end;
    oldest := seq_add(oldest, acked);
    unacked := unacked - acked;

    -- launch
    if busy then
      assert !start[0] "scheduled flit overlaps the previous flit";
      assert !due[0] "replay overlaps a flit in progress";
      busy := false;
    elsif start[0] then
      assert !due[0] "replay overlaps a scheduled flit";
      assert !replaying "scheduled flit during a replay";
      assert !held[next % DEPTH] "replay entry overwritten while unacknowledged";
      held[next % DEPTH] := true;
      held_seq[next % DEPTH] := next;
      next := seq_add(next, 1);
      unacked := unacked + 1;
      scheduled := scheduled - 1;
      busy := true;
    elsif due[0] then
      assert calendar_empty() "replay starts before the last scheduled flit";
      cover "replay restarts a replay" replaying;
      if unacked = 0 then
        end_replay();
      else
        cover "replay of a full buffer" unacked = DEPTH;
        replaying := true;
        replay_next := oldest;
        replay_left := unacked;
        launch_replayed();
      endif;
    elsif replaying & !due[1] then
      cover "sequence wraps mid-replay" replay_next = SEQ_MOD - 1;
      cover "acknowledged flit replayed" !held[replay_next % DEPTH];
      launch_replayed();
    elsif idle & !start[1] & !due[1] & !replaying then
      busy := true;
    endif;

    -- A NAK is ignored with nothing unacknowledged, and one right after
    -- another joins its replay. The model keeps at most two replays due.
    if nak & unacked > 0 & !due[T_REPLAY-1] & replays_due() < 2 then
      cover "NAK with flits in the calendar" !calendar_empty();
      cover "NAK during a replay" replaying;
      cover "NAK before the previous replay starts" replay_due();
      due[T_REPLAY] := true;
      if replaying then
        end_replay();
      endif;
      stop_line[CHECK-1] := true;
    endif;

    -- grant, counted against the replay buffer at once
    if grant & !stopped & unacked + scheduled < DEPTH & !start[CAL-1] then
      start[CAL] := true;
      scheduled := scheduled + 1;
    endif;

    -- advance one cycle
    for i: 0..CAL-1 do
      start[i] := start[i+1];
    end;
    start[CAL] := false;
    for i: 0..T_REPLAY-1 do
      due[i] := due[i+1];
    end;
    due[T_REPLAY] := false;
    if stop_line[0] then
      stopped := true;
    endif;
    for i: 0..CHECK-2 do
      stop_line[i] := stop_line[i+1];
    end;
    stop_line[CHECK-1] := false;
    if stopped & !replaying & !replay_due() &
       !(exists i: 0..CHECK-1 do stop_line[i] end) then
      stopped := false;
    endif;
  end;
end;

invariant "reservations fit the replay buffer"
  unacked + scheduled <= DEPTH;

invariant "scheduled flits are in the calendar"
  scheduled = scheduled_in_calendar();
