const
  SHARED_SNOOP_CREDITS: false;   -- snoops ride REQ credits and REQ ingress
  REQ_CREDITS: 1;
  SNP_CREDITS: 1;
  RSP_CREDITS: 1;
  WIRE: 2;                       -- packed messages in flight each way
  QUEUE: 1;                      -- transmit queue per message class
  COUNT_MOD: 4;                  -- GO counters wrap here

type
  side_t: enum { HOST, DEVICE };
  kind_t: enum { RD_OWN, SNOOP, GO, SNP_RSP };
  channel_t: enum { REQ, SNP, RSP };
  count_t: 0..COUNT_MOD-1;

  msg_t: record
    kind: kind_t;
    line: side_t;       -- lines are named by their home side
    after: count_t;     -- SNOOP at the receiver, GOs unpacked before it
  end;

  fifo_t: record
    count: 0..WIRE;
    q: array[0..WIRE-1] of msg_t;
  end;

  -- Each side is home for its own line and caches the peer's line, so both
  -- directions carry requests, snoops, GOs and snoop responses.
  node_t: record
    -- home of own line
    owner_remote: boolean;
    snooping: boolean;

    -- cache of the peer line
    modified: boolean;
    requesting: boolean;

    -- transmit queues and credits toward the peer
    go_q: fifo_t;
    snp_q: fifo_t;
    req_q: fifo_t;
    rsp_q: fifo_t;
    credits: array[channel_t] of 0..2;

    -- ingress from the peer
    req_in: fifo_t;
    snp_in: fifo_t;
    rsp_in: fifo_t;
    gos_unpacked: count_t;
    gos_delivered: count_t;
  end;

var
  node: array[side_t] of node_t;
  wire: array[side_t] of fifo_t;    -- indexed by sender

-- HELPERS

function other(s: side_t): side_t;
begin
  if s = HOST then return DEVICE; else return HOST; endif;
end;

function snoop_channel(): channel_t;
begin
  if SHARED_SNOOP_CREDITS then return REQ; else return SNP; endif;
end;

function channel_of(k: kind_t): channel_t;
begin
  switch k
  case RD_OWN: return REQ;
  case SNOOP: return snoop_channel();
  else return RSP;
  endswitch;
end;

function initial_credits(c: channel_t): 0..2;
begin
  switch c
  case REQ: return REQ_CREDITS;
  case SNP: if SHARED_SNOOP_CREDITS then return 0; else return SNP_CREDITS; endif;
  else return RSP_CREDITS;
  endswitch;
end;

procedure push(var f: fifo_t; m: msg_t);
begin
  assert f.count < WIRE "queue overflow";
  f.q[f.count] := m;
  f.count := f.count + 1;
end;

procedure pop(var f: fifo_t);
begin
  for i: 0..WIRE-2 do
    f.q[i] := f.q[i+1];
  end;
  undefine f.q[WIRE-1];
  f.count := f.count - 1;
end;

function message(k: kind_t; l: side_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.line := l;
  return m;
end;

function go_waiting(s: side_t; l: side_t): boolean;
begin
  return exists i: 0..WIRE-1 do
    i < node[s].go_q.count & node[s].go_q.q[i].line = l
  end;
end;

-- modular compare, at most COUNT_MOD / 2 GOs outstanding
function gos_done(s: side_t; after: count_t): boolean;
begin
  return (node[s].gos_delivered + COUNT_MOD - after) % COUNT_MOD < COUNT_MOD / 2;
end;

procedure pack(s: side_t; var f: fifo_t);
var m: msg_t;
begin
  m := f.q[0];
  pop(f);
  node[s].credits[channel_of(m.kind)] := node[s].credits[channel_of(m.kind)] - 1;
  push(wire[s], m);
end;

-- an ingress entry consumed returns its credit, whose path the link model covers
procedure consume(r: side_t; var f: fifo_t);
var c: channel_t;
begin
  c := channel_of(f.q[0].kind);
  pop(f);
  node[other(r)].credits[c] := node[other(r)].credits[c] + 1;
end;

startstate
begin
  for s: side_t do
    undefine node[s];
    node[s].owner_remote := false;
    node[s].snooping := false;
    node[s].modified := false;
    node[s].requesting := false;
    node[s].go_q.count := 0;
    node[s].snp_q.count := 0;
    node[s].req_q.count := 0;
    node[s].rsp_q.count := 0;
    for c: channel_t do
      node[s].credits[c] := initial_credits(c);
    end;
    node[s].req_in.count := 0;
    node[s].snp_in.count := 0;
    node[s].rsp_in.count := 0;
    node[s].gos_unpacked := 0;
    node[s].gos_delivered := 0;
    undefine wire[s];
    wire[s].count := 0;
  end;
end;

ruleset s: side_t do

  -- AGENTS

  rule "cache requests the peer line"
    !node[s].modified & !node[s].requesting & node[s].req_q.count < QUEUE
  ==>
  begin
    push(node[s].req_q, message(RD_OWN, other(s)));
    node[s].requesting := true;
  end;

  -- silent clean eviction, so a request can meet a snoop to its own line
  rule "cache evicts the peer line"
    node[s].modified
  ==>
  begin
    node[s].modified := false;
  end;

  rule "home snoops its line back"
    node[s].owner_remote & !node[s].snooping & node[s].snp_q.count < QUEUE
  ==>
  begin
    push(node[s].snp_q, message(SNOOP, s));
    node[s].snooping := true;
  end;

  -- PACKING

  rule "pack GO"
    node[s].go_q.count > 0 & node[s].credits[RSP] > 0 & wire[s].count < WIRE
  ==>
  begin
    pack(s, node[s].go_q);
  end;

  rule "pack snoop response"
    node[s].rsp_q.count > 0 & node[s].credits[RSP] > 0 & wire[s].count < WIRE
  ==>
  begin
    pack(s, node[s].rsp_q);
  end;

  -- a snoop never leaves ahead of an earlier GO to its line
  rule "pack snoop"
    node[s].snp_q.count > 0 & node[s].credits[snoop_channel()] > 0 &
    wire[s].count < WIRE & !go_waiting(s, node[s].snp_q.q[0].line)
  ==>
  begin
    pack(s, node[s].snp_q);
  end;

  rule "pack request"
    node[s].req_q.count > 0 & node[s].credits[REQ] > 0 & wire[s].count < WIRE
  ==>
  begin
    pack(s, node[s].req_q);
  end;

  -- UNPACKING

  rule "unpack"
    wire[other(s)].count > 0
  ==>
  var m: msg_t;
  begin
    m := wire[other(s)].q[0];
    pop(wire[other(s)]);
    switch m.kind
    case GO:
      node[s].gos_unpacked := (node[s].gos_unpacked + 1) % COUNT_MOD;
      push(node[s].rsp_in, m);
    case SNP_RSP:
      push(node[s].rsp_in, m);
    case SNOOP:
      m.after := node[s].gos_unpacked;
      cover "snoop waits for an earlier GO" m.after != node[s].gos_delivered;
      if SHARED_SNOOP_CREDITS then
        push(node[s].req_in, m);
      else
        push(node[s].snp_in, m);
      endif;
    case RD_OWN:
      push(node[s].req_in, m);
    endswitch;
  end;

  -- DELIVERY

  -- GOs and snoop responses are taken without waiting on link traffic
  rule "deliver response"
    node[s].rsp_in.count > 0
  ==>
  begin
    if node[s].rsp_in.q[0].kind = GO then
      assert node[s].requesting & !node[s].modified "GO not expected";
      node[s].modified := true;
      node[s].requesting := false;
      node[s].gos_delivered := (node[s].gos_delivered + 1) % COUNT_MOD;
    else
      assert node[s].snooping "snoop response not expected";
      node[s].owner_remote := false;
      node[s].snooping := false;
    endif;
    consume(s, node[s].rsp_in);
  end;

  rule "deliver snoop"
    node[s].snp_in.count > 0 &
    gos_done(s, node[s].snp_in.q[0].after) &
    node[s].rsp_q.count < QUEUE
  ==>
  begin
    node[s].modified := false;
    push(node[s].rsp_q, message(SNP_RSP, other(s)));
    consume(s, node[s].snp_in);
  end;

  -- The executor takes REQ ingress in order, and a request to a line with
  -- a snoop outstanding waits at the head.
  rule "execute request"
    node[s].req_in.count > 0
  ==>
  var m: msg_t;
  begin
    m := node[s].req_in.q[0];
    if m.kind = SNOOP then
      if gos_done(s, m.after) & node[s].rsp_q.count < QUEUE then
        node[s].modified := false;
        push(node[s].rsp_q, message(SNP_RSP, other(s)));
        consume(s, node[s].req_in);
      endif;
    elsif !node[s].snooping & node[s].go_q.count < QUEUE then
      cover "GO waits for RSP credit" node[s].credits[RSP] = 0;
      node[s].owner_remote := true;
      push(node[s].go_q, message(GO, s));
      consume(s, node[s].req_in);
    else
      cover "request waits for a snoop to its line" node[s].snooping;
    endif;
  end;

end;

-- PROPERTIES

ruleset s: side_t do
  invariant "single owner"
    !node[s].owner_remote -> !node[other(s)].modified;
end;

liveness "requests and snoops complete"
  forall s: side_t do
    !node[s].requesting & !node[s].snooping
  end;
