const
  PORTS: 2;
  INSTS: 2;
  INDEXES: 2;
  MSGS: 2;
  SEND_END: 1;
  AHEAD: 1;
  W: 1;
  D: 1;
  US: 1;
  TS_MAX: 2;
  T_MAX: 3;
  DEPTH: 3;
  IMM_DEPTH: 4;
  OUT_DEPTH: 1;
  OP_DEPTH: 4;
  REQ_DEPTH: 4;
  SEQ_MAX: 8;
  OLD: 9;

type
  port_t: 0..PORTS-1;
  inst_t: 0..INSTS-1;
  index_t: 0..INDEXES-1;
  time_t: 0..T_MAX;
  ts_t: 0..TS_MAX;
  seq_t: 0..SEQ_MAX;
  tag_t: 0..OLD;
  id_t: 0..MSGS;
  key_t: 0..(TS_MAX+1)*PORTS;
  kind_t: enum { NEW_ORDER, CANCEL, MASS_CANCEL, DISCONNECT, REJECT };

  msg_t: record
    kind: kind_t;
    port: port_t;
    id: id_t;
    ts: ts_t;
    late: boolean;
    inst: inst_t;
    index: index_t;
    tag: tag_t;
    has_index: boolean;
    seq: seq_t;
  end;

  gateway_t: record
    up: boolean;
    dropped: boolean;
    sent: 0..MSGS;
    last_ts: ts_t;
    known: boolean;
    known_index: index_t;
    known_tag: tag_t;
    known_inst: inst_t;
    queue: array [0..DEPTH-1] of msg_t;
    count: 0..DEPTH;
    head_key: boolean;
  end;

  op_t: record
    kind: kind_t;
    walker: boolean;
    port: port_t;
    index: index_t;
    tag: tag_t;
  end;

  op_queue_t: record
    ops: array [0..OP_DEPTH-1] of op_t;
    count: 0..OP_DEPTH;
  end;

  list_t: record
    entries: array [0..INDEXES-1] of index_t;
    count: 0..INDEXES;
  end;

  order_t: record
    live: boolean;
    tag: tag_t;
    port: port_t;
    inst: inst_t;
  end;

  request_t: record
    port: port_t;
    seq: seq_t;
  end;

var
  now: time_t;
  gw: array [port_t] of gateway_t;

  imm: array [0..IMM_DEPTH-1] of msg_t;
  imm_count: 0..IMM_DEPTH;
  out: array [0..OUT_DEPTH-1] of msg_t;
  out_count: 0..OUT_DEPTH;
  next_seq: seq_t;
  last_key_valid: boolean;
  last_key: key_t;

  free: array [index_t] of boolean;
  owned: array [index_t] of boolean;
  owner_tag: array [index_t] of tag_t;

  take_seq: seq_t;
  chain: array [port_t] of list_t;
  chain_tag: array [index_t] of tag_t;
  chain_inst: array [index_t] of inst_t;
  chain_port: array [index_t] of port_t;
  linked: array [index_t] of boolean;
  unlinks: list_t;

  ops: array [inst_t] of op_queue_t;
  rec: array [index_t] of order_t;
  book: array [inst_t] of array [port_t] of list_t;

  requests: array [0..REQ_DEPTH-1] of request_t;
  request_count: 0..REQ_DEPTH;
  walking: boolean;
  walk_port: port_t;
  walk_seq: seq_t;
  walk_started: boolean;
  walk_cursor: tag_t;
  cancelled_before: array [port_t] of 0..SEQ_MAX+1;

  released: array [port_t] of array [id_t] of boolean;

-- merge key
function key(p: port_t; ts: ts_t): key_t;
begin
  return ts * PORTS + (p + PORTS - (ts / US) % PORTS) % PORTS;
end;

function all_heads_loaded(): boolean;
begin
  return forall q: port_t do gw[q].count = 0 | gw[q].head_key end;
end;

-- port chosen by the merge, PORTS when none may go
function merge_pick(): 0..PORTS;
var best: 0..PORTS;
begin
  if !all_heads_loaded() then return PORTS; end;
  for q: port_t do
    if gw[q].count > 0 & gw[q].queue[0].late then return q; end;
  end;
  best := PORTS;
  for q: port_t do
    if gw[q].count > 0 then
      if best = PORTS then
        best := q;
      elsif key(q, gw[q].queue[0].ts) < key(best, gw[best].queue[0].ts) then
        best := q;
      end;
    end;
  end;
  if best != PORTS then
    if now < gw[best].queue[0].ts + W then return PORTS; end;
  end;
  return best;
end;

procedure list_append(var l: list_t; i: index_t);
begin
  l.entries[l.count] := i;
  l.count := l.count + 1;
end;

procedure list_remove(var l: list_t; i: index_t);
var found: boolean;
begin
  found := false;
  for e := 0 to INDEXES-2 do
    if e < l.count & l.entries[e] = i then found := true; end;
    if found & e + 1 < l.count then l.entries[e] := l.entries[e+1]; end;
  end;
  if found | (l.count > 0 & l.entries[l.count-1] = i) then
    l.count := l.count - 1;
    undefine l.entries[l.count];
  end;
end;

procedure push_op(inst: inst_t; kind: kind_t; walker: boolean; p: port_t; i: index_t; t: tag_t);
var o: op_t;
begin
  o.kind := kind;
  o.walker := walker;
  o.port := p;
  o.index := i;
  o.tag := t;
  ops[inst].ops[ops[inst].count] := o;
  ops[inst].count := ops[inst].count + 1;
end;

procedure unlink(i: index_t);
begin
  list_append(unlinks, i);
end;

procedure start_walk(r: request_t);
begin
  walking := true;
  walk_port := r.port;
  walk_seq := r.seq;
  walk_started := false;
end;

-- sequencer output, with the allocation at release
procedure sequence(m: msg_t);
var msg: msg_t;
begin
  msg := m;
  assert !released[msg.port][msg.id] "message sequenced twice";
  released[msg.port][msg.id] := true;
  msg.seq := next_seq;
  next_seq := next_seq + 1;
  if msg.kind = NEW_ORDER then
    msg.has_index := false;
    for i: index_t do
      if !msg.has_index & free[i] then
        msg.has_index := true;
        msg.index := i;
        msg.tag := msg.seq;
        free[i] := false;
        assert !owned[i] "free handle has an owner";
        owned[i] := true;
        owner_tag[i] := msg.seq;
      end;
    end;
  end;
  out[out_count] := msg;
  out_count := out_count + 1;
end;

-- ingress into the hold-back queue, or a reject into the immediate queue
procedure enter(p: port_t; msg: msg_t);
var m: msg_t;
begin
  m := msg;
  if m.ts > now + AHEAD & m.kind != DISCONNECT then
    m.kind := REJECT;
    imm[imm_count] := m;
    imm_count := imm_count + 1;
  else
    m.late := now + D > m.ts + W;
    gw[p].last_ts := m.ts;
    gw[p].queue[gw[p].count] := m;
    gw[p].count := gw[p].count + 1;
  end;
end;

function walk_target(): 0..INDEXES;
var c: list_t; i: index_t;
begin
  c := chain[walk_port];
  for e := 0 to INDEXES-1 do
    if e < c.count then
      i := c.entries[e];
      if !walk_started | chain_tag[i] > walk_cursor then
        -- the walk ends at the first order sequenced after the request
        if chain_tag[i] < walk_seq then return i; end;
        return INDEXES;
      end;
    end;
  end;
  return INDEXES;
end;

function quiescent(): boolean;
begin
  return now = T_MAX & out_count = 0 & imm_count = 0 & unlinks.count = 0
    & request_count = 0 & !walking
    & (forall p: port_t do gw[p].count = 0 end)
    & (forall n: inst_t do ops[n].count = 0 end);
end;

startstate
begin
  now := 0;
  for p: port_t do
    gw[p].up := true;
    gw[p].dropped := false;
    gw[p].sent := 0;
    gw[p].last_ts := 0;
    gw[p].known := false;
    gw[p].count := 0;
    gw[p].head_key := false;
    chain[p].count := 0;
    request_count := 0;
    cancelled_before[p] := 0;
    for n: inst_t do book[n][p].count := 0; end;
    for i: id_t do released[p][i] := false; end;
  end;
  imm_count := 0;
  out_count := 0;
  next_seq := 0;
  take_seq := 0;
  last_key_valid := false;
  unlinks.count := 0;
  walking := false;
  for n: inst_t do ops[n].count := 0; end;
  for i: index_t do
    free[i] := true;
    owned[i] := false;
    linked[i] := false;
    rec[i].live := false;
  end;
  -- record 0 still holds an order from before reset, and gateway 0 knows its
  -- handle. the init sweep clears only the live bit.
  rec[0].tag := OLD;
  rec[0].port := 0;
  rec[0].inst := 1;
  gw[0].known := true;
  gw[0].known_index := 0;
  gw[0].known_tag := OLD;
  gw[0].known_inst := 1;
end;

-- gateways
ruleset p: port_t; k: 0..2; ts: ts_t do
  rule "send"
    gw[p].up & gw[p].sent < MSGS & imm_count < IMM_DEPTH & now <= SEND_END & ts >= gw[p].last_ts
    & (k != 1 | gw[p].known)
  ==>
  var m: msg_t;
  begin
    m.port := p;
    m.id := gw[p].sent;
    m.ts := ts;
    m.late := false;
    switch k
    case 0:
      m.kind := NEW_ORDER;
      m.inst := 0;
    case 1:
      m.kind := CANCEL;
      m.inst := gw[p].known_inst;
      m.index := gw[p].known_index;
      m.tag := gw[p].known_tag;
    else
      m.kind := MASS_CANCEL;
    end;
    gw[p].sent := gw[p].sent + 1;
    enter(p, m);
  end;
endruleset;

ruleset p: port_t do
  -- only the last port disconnects, to keep the state space small
  rule "link down"
    p = PORTS-1 & gw[p].up & !gw[p].dropped & now <= SEND_END
  ==>
  var m: msg_t;
  begin
    m.kind := DISCONNECT;
    m.port := p;
    m.id := MSGS;
    m.late := false;
    -- the marker is stamped no lower than the port's last timestamp, to keep the
    -- port's keys in order
    if now > gw[p].last_ts then
      m.ts := now;
    else
      m.ts := gw[p].last_ts;
    end;
    gw[p].up := false;
    gw[p].dropped := true;
    enter(p, m);
  end;

  rule "load head key"
    gw[p].count > 0 & !gw[p].head_key
  ==>
  begin
    gw[p].head_key := true;
  end;
endruleset;

-- with D of one time unit, a message is in its queue before the time input moves on
rule "time"
  now < T_MAX
==>
begin
  now := now + 1;
end;

-- sequencer
rule "merge release"
  out_count < OUT_DEPTH & merge_pick() != PORTS
==>
var p: port_t; m: msg_t; k: key_t;
begin
  p := merge_pick();
  m := gw[p].queue[0];
  for e := 0 to DEPTH-2 do gw[p].queue[e] := gw[p].queue[e+1]; end;
  gw[p].count := gw[p].count - 1;
  undefine gw[p].queue[gw[p].count];
  gw[p].head_key := false;
  if !m.late then
    k := key(p, m.ts);
    assert !last_key_valid | k >= last_key "released out of (timestamp, rank) order";
    last_key_valid := true;
    last_key := k;
  end;
  sequence(m);
end;

rule "immediate release"
  out_count < OUT_DEPTH & imm_count > 0
==>
var m: msg_t;
begin
  m := imm[0];
  for e := 0 to IMM_DEPTH-2 do imm[e] := imm[e+1]; end;
  imm_count := imm_count - 1;
  undefine imm[imm_count];
  sequence(m);
end;

-- dispatcher take
rule "take"
  out_count > 0
  & (out[0].kind != NEW_ORDER | !out[0].has_index | ops[out[0].inst].count < OP_DEPTH)
  & (out[0].kind != CANCEL | ops[out[0].inst].count < OP_DEPTH)
  & ((out[0].kind != MASS_CANCEL & out[0].kind != DISCONNECT) | request_count < REQ_DEPTH)
==>
var m: msg_t; r: request_t;
begin
  m := out[0];
  out_count := out_count - 1;
  undefine out[out_count];
  assert m.seq = take_seq "sequence number gap";
  take_seq := take_seq + 1;
  switch m.kind
  case NEW_ORDER:
    if m.has_index then
      assert !linked[m.index] "handle linked twice";
      linked[m.index] := true;
      list_append(chain[m.port], m.index);
      chain_tag[m.index] := m.tag;
      chain_inst[m.index] := m.inst;
      chain_port[m.index] := m.port;
      push_op(m.inst, NEW_ORDER, false, m.port, m.index, m.tag);
    end;
  case CANCEL:
    push_op(m.inst, CANCEL, false, m.port, m.index, m.tag);
  case MASS_CANCEL, DISCONNECT:
    r.port := m.port;
    r.seq := m.seq;
    if !walking & request_count = 0 then
      start_walk(r);
    else
      requests[request_count] := r;
      request_count := request_count + 1;
    end;
  else
  end;
end;

-- core step, one instrument queue at a time
ruleset n: inst_t do
  rule "step"
    ops[n].count > 0 & unlinks.count + 2 <= INDEXES
  ==>
  var o: op_t; i: index_t; y: index_t; other: port_t;
  begin
    o := ops[n].ops[0];
    for e := 0 to OP_DEPTH-2 do ops[n].ops[e] := ops[n].ops[e+1]; end;
    ops[n].count := ops[n].count - 1;
    undefine ops[n].ops[ops[n].count];
    i := o.index;
    if o.kind = NEW_ORDER then
      assert !rec[i].live | rec[i].tag = OLD "insert over a live order";
      other := 1 - o.port;
      gw[o.port].known := true;
      gw[o.port].known_index := i;
      gw[o.port].known_tag := o.tag;
      gw[o.port].known_inst := n;
      if book[n][other].count > 0 then
        y := book[n][other].entries[0];
        list_remove(book[n][other], y);
        rec[y].live := false;
        unlink(y);
        unlink(i);
      else
        rec[i].live := true;
        rec[i].tag := o.tag;
        rec[i].port := o.port;
        rec[i].inst := n;
        list_append(book[n][o.port], i);
      end;
    else
      if rec[i].live & rec[i].tag = o.tag & rec[i].inst = n then
        assert owned[i] & owner_tag[i] = o.tag "stale handle acted on another order";
        list_remove(book[n][rec[i].port], i);
        rec[i].live := false;
        unlink(i);
      end;
    end;
  end;
endruleset;

-- chain unit, unlink then free
rule "unlink and free"
  unlinks.count > 0
==>
var i: index_t;
begin
  i := unlinks.entries[0];
  list_remove(unlinks, i);
  assert linked[i] "unlink of an index not in a chain";
  list_remove(chain[chain_port[i]], i);
  linked[i] := false;
  undefine chain_tag[i];
  undefine chain_inst[i];
  undefine chain_port[i];
  assert !rec[i].live "free of a live order";
  assert !free[i] "handle freed twice";
  free[i] := true;
  owned[i] := false;
  undefine owner_tag[i];
end;

-- walker
rule "walk start"
  !walking & request_count > 0
==>
var r: request_t;
begin
  r := requests[0];
  for e := 0 to REQ_DEPTH-2 do requests[e] := requests[e+1]; end;
  request_count := request_count - 1;
  undefine requests[request_count];
  start_walk(r);
end;

rule "walk step"
  walking & (walk_target() = INDEXES | ops[chain_inst[walk_target()]].count < OP_DEPTH)
==>
var i: index_t;
begin
  if walk_target() = INDEXES then
    walking := false;
    if cancelled_before[walk_port] < walk_seq then cancelled_before[walk_port] := walk_seq; end;
    undefine walk_port;
    undefine walk_seq;
    undefine walk_started;
    undefine walk_cursor;
  else
    i := walk_target();
    assert chain_tag[i] < walk_seq "walk cancels an order sequenced after its request";
    push_op(chain_inst[i], CANCEL, true, walk_port, i, chain_tag[i]);
    walk_started := true;
    walk_cursor := chain_tag[i];
  end;
end;

rule "idle"
  quiescent()
==>
begin
end;

invariant "free list matches owners"
  forall i: index_t do free[i] = !owned[i] end;

invariant "chain entries owned"
  forall p: port_t do forall e: 0..INDEXES-1 do
    e >= chain[p].count | (owned[chain[p].entries[e]] & linked[chain[p].entries[e]]
      & owner_tag[chain[p].entries[e]] = chain_tag[chain[p].entries[e]])
  end end;

invariant "resting orders owned and linked"
  forall i: index_t do !rec[i].live | rec[i].tag = OLD | (owned[i] & linked[i] & owner_tag[i] = rec[i].tag) end;

invariant "nothing lost"
  !quiescent() | forall p: port_t do
    (forall k: id_t do (k < gw[p].sent | (k = MSGS & gw[p].dropped)) -> released[p][k] end)
    & (forall k: id_t do released[p][k] -> (k < gw[p].sent | (k = MSGS & gw[p].dropped)) end)
  end;

invariant "quiescent handles"
  !quiescent() | forall i: index_t do owned[i] = (rec[i].live & rec[i].tag != OLD) end;

invariant "mass cancel complete"
  !quiescent() | forall i: index_t do
    !rec[i].live | rec[i].tag = OLD | rec[i].tag >= cancelled_before[rec[i].port]
  end;
