const
  SEQ_MOD: 8;          -- sequence numbers wrap here
  DEPTH: 2;            -- replay buffer entries, scheduled or sent
  WINDOW: 2;           -- duplicate window behind the expected number
  CREDIT_EVERY: 2;     -- protocol flits with seq % CREDIT_EVERY = 0 carry a credit unit
  CREDITS: 2;          -- initial REQ credits granted by each side
  COUNT_MOD: 8;        -- freed-credit counts wrap here
  TAG_MOD: 16;         -- ghost message number, twice the sequence range
  QUEUE: 2;            -- flits on the wire each way
  TAIL: 1;             -- INIT flits with seen = 1 sent after leaving INIT
  RETRY_LIMIT: 2;      -- replays without progress before a link reset
  FAULTS: 2;           -- lost or corrupted flits, both directions
  RESETS: 1;           -- spontaneous link or full resets, both sides

type
  side_t: enum { ROOT, ENDPOINT };
  lstate_t: enum { DOWN, INIT, BOOT, ACTIVE };
  kind_t: enum { F_INIT, F_IDLE, F_PROT };
  msg_t: enum { M_GRANT, M_DATA };
  seq_t: 0..SEQ_MOD-1;
  count_t: 0..COUNT_MOD-1;
  tag_t: 0..TAG_MOD-1;
  depth_t: 0..DEPTH;
  credit_t: 0..CREDITS;

  flit_t: record
    kind: kind_t;
    seen: boolean;     -- INIT only
    seq: seq_t;        -- PROT only
    msg: msg_t;        -- PROT only
    ack: seq_t;        -- link fields, not in INIT
    nak: boolean;
    credit: count_t;   -- IDLE, and PROT with a credit unit
    tag: tag_t;        -- ghost, PROT only
    stale: boolean;    -- ghost, sender has reset since it was sent
  end;

  channel_t: record
    count: 0..QUEUE;
    q: array[0..QUEUE-1] of flit_t;
  end;

  agent_t: record
    state: lstate_t;

    -- bring-up
    seen: boolean;         -- any INIT received
    got_seen: boolean;     -- INIT with seen = 1 received
    sent_seen: boolean;    -- INIT with seen = 1 sent
    tail: 0..TAIL;
    heard: boolean;        -- non-INIT flit received since leaving INIT

    -- transmit
    oldest: seq_t;         -- oldest unacknowledged
    count: depth_t;        -- replay entries in use
    sent: depth_t;         -- entries sent at least once
    entry: array[0..DEPTH-1] of msg_t;
    replay_req: boolean;
    replaying: boolean;
    replay_next: depth_t;
    retries: 0..RETRY_LIMIT;
    own_grant: boolean;
    credits: credit_t;
    last_unit: count_t;

    -- receive
    expected: seq_t;
    discard: boolean;
    nak_pending: boolean;
    ack_dirty: boolean;
    credit_dirty: boolean;
    granted: boolean;
    ingress: credit_t;
    freed: count_t;

    -- ghosts
    tag_oldest: tag_t;
    rx_tag: tag_t;
    paired: boolean;       -- accepted grant is from the peer's current epoch
    inflight: credit_t;    -- own DATA of this epoch not yet delivered
  end;

var
  agent: array[side_t] of agent_t;
  chan: array[side_t] of channel_t;    -- indexed by sender
  faults: 0..FAULTS;
  resets: 0..RESETS;

-- HELPERS

function other(s: side_t): side_t;
begin
  if s = ROOT then return ENDPOINT; else return ROOT; endif;
end;

function quiet(): boolean;
begin
  return chan[ROOT].count = 0 & chan[ENDPOINT].count = 0;
end;

-- The hold after a reset must outlast every flit already on the wire and
-- every INIT flit the peer sends in reply to those.
function hold_done(s: side_t): boolean;
begin
  return chan[other(s)].count = 0 & agent[other(s)].tail = 0 &
         forall i: 0..QUEUE-1 do
           i >= chan[s].count | !chan[s].q[i].stale
         end;
end;

function carries_credit(f: flit_t): boolean;
begin
  return f.kind = F_IDLE | (f.kind = F_PROT & f.seq % CREDIT_EVERY = 0);
end;

procedure push(s: side_t; f: flit_t);
begin
  assert chan[s].count < QUEUE "channel overflow";
  chan[s].q[chan[s].count] := f;
  chan[s].count := chan[s].count + 1;
end;

procedure pop(s: side_t);
begin
  for i: 0..QUEUE-2 do
    chan[s].q[i] := chan[s].q[i+1];
  end;
  undefine chan[s].q[QUEUE-1];
  chan[s].count := chan[s].count - 1;
end;

-- RESET

procedure restart(s: side_t);
begin
  for i: 0..QUEUE-1 do
    if i < chan[s].count then
      chan[s].q[i].stale := true;
    endif;
  end;
  agent[other(s)].paired := false;

  undefine agent[s];
  agent[s].state := DOWN;
  agent[s].seen := false;
  agent[s].got_seen := false;
  agent[s].sent_seen := false;
  agent[s].tail := 0;
  agent[s].heard := false;
  agent[s].oldest := 0;
  agent[s].count := 0;
  agent[s].sent := 0;
  agent[s].replay_req := false;
  agent[s].replaying := false;
  agent[s].retries := 0;
  agent[s].own_grant := false;
  agent[s].credits := 0;
  agent[s].last_unit := 0;
  agent[s].expected := 0;
  agent[s].discard := false;
  agent[s].nak_pending := false;
  agent[s].ack_dirty := false;
  agent[s].credit_dirty := false;
  agent[s].granted := false;
  agent[s].ingress := 0;
  agent[s].freed := 0;
  agent[s].tag_oldest := 0;
  agent[s].paired := false;
  agent[s].inflight := 0;
end;

-- TRANSMIT SIDE

procedure request_replay(s: side_t);
begin
  if agent[s].retries = RETRY_LIMIT then
    cover "retry limit reached" true;
    restart(s);
  else
    agent[s].retries := agent[s].retries + 1;
    agent[s].replay_req := true;
    agent[s].replaying := false;
    undefine agent[s].replay_next;
  endif;
end;

procedure advance(s: side_t; k: depth_t);
begin
  for i: 0..DEPTH-1 do
    if i + k < agent[s].count then
      agent[s].entry[i] := agent[s].entry[i+k];
    else
      undefine agent[s].entry[i];
    endif;
  end;
  agent[s].oldest := (agent[s].oldest + k) % SEQ_MOD;
  agent[s].tag_oldest := (agent[s].tag_oldest + k) % TAG_MOD;
  agent[s].count := agent[s].count - k;
  agent[s].sent := agent[s].sent - k;
  agent[s].retries := 0;
  if agent[s].replaying then
    if agent[s].replay_next > k then
      agent[s].replay_next := agent[s].replay_next - k;
    else
      agent[s].replay_next := 0;
    endif;
  endif;
  if agent[s].sent = 0 then
    agent[s].replay_req := false;
    agent[s].replaying := false;
    undefine agent[s].replay_next;
  endif;
end;

procedure take_ack(s: side_t; ack: seq_t);
var k: 0..SEQ_MOD-1;
begin
  k := (ack + 1 + SEQ_MOD - agent[s].oldest) % SEQ_MOD;
  assert k <= agent[s].sent "ack for a flit never sent";
  if k > 0 then
    advance(s, k);
  endif;
end;

procedure take_credit(s: side_t; unit: count_t);
var diff: count_t;
begin
  diff := (unit + COUNT_MOD - agent[s].last_unit) % COUNT_MOD;
  assert agent[s].credits + diff <= CREDITS "credit overflow";
  cover "credit return during discard" diff > 0 & agent[s].discard;
  agent[s].credits := agent[s].credits + diff;
  agent[s].last_unit := unit;
end;

-- link fields written at each transmission
procedure stamp(s: side_t; var f: flit_t);
begin
  f.ack := (agent[s].expected + SEQ_MOD - 1) % SEQ_MOD;
  f.nak := agent[s].nak_pending;
  agent[s].nak_pending := false;
  agent[s].ack_dirty := false;
  if carries_credit(f) then
    f.credit := agent[s].freed;
    agent[s].credit_dirty := false;
  endif;
end;

procedure send_entry(s: side_t; i: depth_t);
var f: flit_t;
begin
  undefine f;
  f.kind := F_PROT;
  f.seq := (agent[s].oldest + i) % SEQ_MOD;
  f.msg := agent[s].entry[i];
  f.tag := (agent[s].tag_oldest + i) % TAG_MOD;
  f.stale := false;
  stamp(s, f);
  push(s, f);
end;

procedure check_active(s: side_t);
begin
  if agent[s].state = BOOT & agent[s].own_grant & agent[s].granted then
    agent[s].state := ACTIVE;
  endif;
end;

procedure check_leave_init(s: side_t);
begin
  if agent[s].state = INIT & agent[s].got_seen & agent[s].sent_seen then
    agent[s].state := BOOT;
    agent[s].tail := TAIL;
  endif;
end;

-- RECEIVE SIDE

procedure deliver(r: side_t; f: flit_t);
var s: side_t;
begin
  s := other(r);
  if f.msg = M_GRANT then
    assert !agent[r].granted "second grant in one epoch";
    agent[r].granted := true;
    agent[r].credits := agent[r].credits + CREDITS;
    agent[r].paired := !f.stale;
    agent[r].rx_tag := (f.tag + 1) % TAG_MOD;
    check_active(r);
  else
    assert agent[r].granted "data before grant";
    assert f.tag = agent[r].rx_tag "data out of order";
    assert f.stale = !agent[r].paired "data from another epoch";
    assert agent[r].ingress < CREDITS "ingress overflow";
    cover "data after sequence wrap" f.tag >= SEQ_MOD;
    agent[r].ingress := agent[r].ingress + 1;
    agent[r].rx_tag := (agent[r].rx_tag + 1) % TAG_MOD;
    if !f.stale then
      agent[s].inflight := agent[s].inflight - 1;
    endif;
  endif;
end;

procedure start_discard(r: side_t);
begin
  if !agent[r].discard then
    agent[r].discard := true;
    agent[r].nak_pending := true;
  endif;
end;

procedure take_prot(r: side_t; f: flit_t);
var d: seq_t;
begin
  d := (f.seq + SEQ_MOD - agent[r].expected) % SEQ_MOD;
  if d = 0 then
    deliver(r, f);
    agent[r].expected := (agent[r].expected + 1) % SEQ_MOD;
    agent[r].discard := false;
    agent[r].ack_dirty := true;
  elsif d >= SEQ_MOD - WINDOW then
    cover "duplicate dropped" f.msg = M_DATA;
    agent[r].ack_dirty := true;
  else
    start_discard(r);
  endif;
end;

procedure receive(r: side_t; f: flit_t);
begin
  switch agent[r].state
  case DOWN:
  case INIT:
    if f.kind = F_INIT then
      agent[r].seen := true;
      if f.seen then
        agent[r].got_seen := true;
      endif;
      check_leave_init(r);
    endif;
  case BOOT, ACTIVE:
    if f.kind = F_INIT then
      if !f.seen then
        cover "peer reset detected" agent[r].state = ACTIVE;
        restart(r);
      elsif !agent[r].heard then
        -- answered until the peer's first non-INIT flit, so a lost end of
        -- the peer's handshake cannot leave it in INIT
        cover "INIT answered" agent[r].tail = 0;
        agent[r].tail := TAIL;
      endif;
    else
      agent[r].heard := true;
      if f.kind = F_PROT then
        take_prot(r, f);
      endif;
      if carries_credit(f) then
        take_credit(r, f.credit);
      endif;
      take_ack(r, f.ack);
      if f.nak & agent[r].sent > 0 then
        cover "NAK during replay" agent[r].replaying;
        cover "NAK with new flits waiting" agent[r].sent < agent[r].count;
        request_replay(r);
      endif;
    endif;
  endswitch;
end;

procedure receive_bad(r: side_t);
begin
  if agent[r].state = BOOT | agent[r].state = ACTIVE then
    start_discard(r);
  endif;
end;

-- START

startstate
begin
  undefine chan;
  chan[ROOT].count := 0;
  chan[ENDPOINT].count := 0;
  restart(ROOT);
  restart(ENDPOINT);
  faults := 0;
  resets := 0;
end;

-- RULES

ruleset s: side_t do

  rule "link up"
    agent[s].state = DOWN & hold_done(s)
  ==>
  begin
    agent[s].state := INIT;
  end;

  rule "send INIT"
    chan[s].count < QUEUE &
    (agent[s].state = INIT |
     ((agent[s].state = BOOT | agent[s].state = ACTIVE) & agent[s].tail > 0))
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := F_INIT;
    if agent[s].state = INIT then
      f.seen := agent[s].seen;
    else
      f.seen := true;
      agent[s].tail := agent[s].tail - 1;
    endif;
    if f.seen then
      agent[s].sent_seen := true;
    endif;
    push(s, f);
    check_leave_init(s);
  end;

  rule "schedule GRANT"
    agent[s].state = BOOT & !agent[s].own_grant &
    (s = ROOT | agent[s].granted) &
    agent[s].count < DEPTH & !agent[s].replay_req & !agent[s].replaying
  ==>
  begin
    agent[s].entry[agent[s].count] := M_GRANT;
    agent[s].count := agent[s].count + 1;
    agent[s].own_grant := true;
    check_active(s);
  end;

  rule "schedule DATA"
    s = ROOT & agent[s].state = ACTIVE & agent[s].credits > 0 &
    agent[s].count < DEPTH & !agent[s].replay_req & !agent[s].replaying
  ==>
  begin
    agent[s].entry[agent[s].count] := M_DATA;
    agent[s].count := agent[s].count + 1;
    agent[s].credits := agent[s].credits - 1;
    agent[s].inflight := agent[s].inflight + 1;
  end;

  rule "consume"
    agent[s].ingress > 0
  ==>
  begin
    agent[s].ingress := agent[s].ingress - 1;
    agent[s].freed := (agent[s].freed + 1) % COUNT_MOD;
    agent[s].credit_dirty := true;
  end;

  rule "send new PROT"
    (agent[s].state = BOOT | agent[s].state = ACTIVE) & agent[s].tail = 0 &
    chan[s].count < QUEUE & agent[s].sent < agent[s].count
  ==>
  begin
    send_entry(s, agent[s].sent);
    agent[s].sent := agent[s].sent + 1;
  end;

  rule "send replay"
    (agent[s].state = BOOT | agent[s].state = ACTIVE) & agent[s].tail = 0 &
    chan[s].count < QUEUE & agent[s].sent = agent[s].count &
    (agent[s].replay_req | agent[s].replaying)
  ==>
  begin
    if agent[s].replay_req then
      agent[s].replay_req := false;
      agent[s].replaying := true;
      agent[s].replay_next := 0;
    endif;
    send_entry(s, agent[s].replay_next);
    agent[s].replay_next := agent[s].replay_next + 1;
    if agent[s].replay_next = agent[s].sent then
      agent[s].replaying := false;
      undefine agent[s].replay_next;
    endif;
  end;

  -- An IDLE goes out for an ack, a NAK or a credit return, and as a
  -- keep-alive on a quiet line.
  rule "send IDLE"
    (agent[s].state = BOOT | agent[s].state = ACTIVE) & agent[s].tail = 0 &
    chan[s].count < QUEUE & agent[s].sent = agent[s].count &
    !agent[s].replay_req & !agent[s].replaying &
    (agent[s].ack_dirty | agent[s].nak_pending | agent[s].credit_dirty |
     quiet())
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := F_IDLE;
    stamp(s, f);
    push(s, f);
  end;

  rule "receive"
    chan[other(s)].count > 0
  ==>
  var f: flit_t;
  begin
    f := chan[other(s)].q[0];
    pop(other(s));
    receive(s, f);
  end;

  rule "replay timer"
    (agent[s].state = BOOT | agent[s].state = ACTIVE) & quiet() &
    agent[s].sent > 0 & !agent[s].replay_req & !agent[s].replaying
  ==>
  begin
    cover "replay timer" true;
    request_replay(s);
  end;

  rule "NAK timer"
    (agent[s].state = BOOT | agent[s].state = ACTIVE) & quiet() &
    agent[s].discard & !agent[s].nak_pending
  ==>
  begin
    agent[s].nak_pending := true;
  end;

  -- FAULTS

  rule "lose flit"
    faults < FAULTS & chan[s].count > 0
  ==>
  begin
    pop(s);
    faults := faults + 1;
  end;

  rule "corrupt flit"
    faults < FAULTS & chan[s].count > 0
  ==>
  begin
    pop(s);
    receive_bad(other(s));
    faults := faults + 1;
  end;

  rule "reset"
    resets < RESETS
  ==>
  begin
    restart(s);
    resets := resets + 1;
  end;

end;

-- Ending the fault period early lets the liveness check start from any
-- state with no lost flit and no reset left to escape through.
rule "faults end"
  faults < FAULTS | resets < RESETS
==>
begin
  faults := FAULTS;
  resets := RESETS;
end;

-- PROPERTIES

ruleset s: side_t do
  invariant "credit conservation"
    (agent[s].paired & (agent[other(s)].paired | !agent[other(s)].granted)) ->
    agent[s].credits + agent[s].inflight + agent[other(s)].ingress +
      (agent[other(s)].freed + COUNT_MOD - agent[s].last_unit) % COUNT_MOD
      = CREDITS;
end;

liveness "link comes up and drains"
  faults < FAULTS | resets < RESETS |
  forall s: side_t do
    agent[s].state = ACTIVE & agent[s].paired & agent[s].count = 0 &
    agent[s].ingress = 0 & agent[s].credits = CREDITS & chan[s].count = 0
  end;
