const
  PARTS: 2;
  INDEXES: 3;
  NULL: 3;
  SEQ_MAX: 6;
  WALKS: 2;

type
  part_t: 0..PARTS-1;
  index_t: 0..INDEXES-1;
  link_t: 0..NULL;
  seq_t: 0..SEQ_MAX;
  count_t: 0..INDEXES;
  op_kind_t: enum { LINK, UNLINK, WALK };
  phase_t: enum { READ, ISSUE };

  op_t: record
    kind: op_kind_t;
    part: part_t;
    index: index_t;
    seq: seq_t;
    -- read data, captured in the read stage
    tail: link_t;
    head: link_t;
    count: count_t;
    prev: link_t;
    next: link_t;
  end;

var
  -- participant RAM
  head: array [part_t] of link_t;
  tail: array [part_t] of link_t;
  count: array [part_t] of count_t;

  -- order link RAMs
  prev: array [index_t] of link_t;
  next: array [index_t] of link_t;
  walk_next: array [index_t] of link_t;
  owner: array [index_t] of part_t;
  order_seq: array [index_t] of seq_t;

  -- pipeline: the op read last cycle writes this cycle
  write_valid: boolean;
  write_op: op_t;

  -- walker
  walking: boolean;
  walk_part: part_t;
  walk_seq: seq_t;
  cursor: link_t;
  phase: phase_t;
  read_next: link_t;
  read_seq: seq_t;
  stalled_cycles: 0..3;

  -- sequence numbers and ghost state
  next_seq: seq_t;
  walks_left: 0..WALKS;
  free: array [index_t] of boolean;
  linked: array [index_t] of boolean;
  unlink_sent: array [index_t] of boolean;
  issued: array [index_t] of boolean;

function chain_ok(p: part_t): boolean;
var x: link_t; last: link_t; n: 0..INDEXES+1;
begin
  n := 0;
  last := NULL;
  if count[p] = 0 then
    return forall i: index_t do !(linked[i] & owner[i] = p) end;
  end;
  x := head[p];
  while x != NULL & n <= INDEXES do
    if !linked[x] | owner[x] != p | prev[x] != last | walk_next[x] != next[x] then return false; end;
    if last != NULL then
      if order_seq[last] >= order_seq[x] then return false; end;
    end;
    last := x;
    x := next[x];
    n := n + 1;
  end;
  if n != count[p] | last != tail[p] then return false; end;
  return true;
end;

function members(p: part_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: index_t do
    if linked[i] & owner[i] = p then n := n + 1; end;
  end;
  return n;
end;

procedure end_walk();
begin
  for i: index_t do
    if linked[i] & owner[i] = walk_part & order_seq[i] < walk_seq then
      assert issued[i] | unlink_sent[i] "walk ended before an older order";
    end;
  end;
  walking := false;
  undefine walk_part;
  undefine walk_seq;
  undefine cursor;
  undefine phase;
  undefine read_next;
  undefine read_seq;
end;

startstate
begin
  for p: part_t do
    head[p] := NULL;
    tail[p] := NULL;
    count[p] := 0;
  end;
  for i: index_t do
    free[i] := true;
    linked[i] := false;
    unlink_sent[i] := false;
    issued[i] := false;
  end;
  write_valid := false;
  walking := false;
  stalled_cycles := 0;
  next_seq := 0;
  walks_left := WALKS;
end;

-- one clock cycle: input op kind k on participant p and index x, and a walker stall
ruleset k: op_kind_t; p: part_t; x: index_t; none: boolean; stall: boolean do
  rule "cycle"
    (none & k = LINK & p = 0 & x = 0)
    | (!none & k = LINK & free[x] & next_seq < SEQ_MAX)
    | (!none & k = UNLINK & p = 0 & linked[x] & !unlink_sent[x])
    | (!none & k = WALK & x = 0 & !walking & walks_left > 0 & next_seq < SEQ_MAX
       & !(write_valid & write_op.kind = WALK))
  ==>
  var w: op_t; r: op_t; moved: boolean; start_cursor: link_t;
      walker_active: boolean; progressed: boolean;
  begin
    -- walker, on the RAM contents before this cycle's write
    walker_active := walking;
    if walking then
      start_cursor := cursor;
    end;
    progressed := false;
    if walking & !stall then
      progressed := true;
      if phase = READ then
        read_next := walk_next[cursor];
        read_seq := order_seq[cursor];
        phase := ISSUE;
      else
        if read_seq >= walk_seq then
          end_walk();
        else
          assert !free[cursor] & linked[cursor] "walker holds a freed handle";
          assert owner[cursor] = walk_part & order_seq[cursor] < walk_seq
            "walker reached an order linked after its request";
          issued[cursor] := true;
          cursor := read_next;
          phase := READ;
          undefine read_next;
          undefine read_seq;
          if cursor = NULL then end_walk(); end;
        end;
      end;
    end;

    -- write stage
    moved := false;
    if write_valid then
      w := write_op;
      switch w.kind
      case LINK:
        if w.count = 0 then
          head[w.part] := w.index;
        else
          next[w.tail] := w.index;
          walk_next[w.tail] := w.index;
        end;
        prev[w.index] := w.tail;
        next[w.index] := NULL;
        walk_next[w.index] := NULL;
        tail[w.part] := w.index;
        count[w.part] := w.count + 1;
        owner[w.index] := w.part;
        order_seq[w.index] := w.seq;
        linked[w.index] := true;
      case UNLINK:
        if w.prev = NULL then
          head[w.part] := w.next;
        else
          next[w.prev] := w.next;
          walk_next[w.prev] := w.next;
        end;
        if w.next = NULL then
          tail[w.part] := w.prev;
        else
          prev[w.next] := w.prev;
        end;
        count[w.part] := w.count - 1;
        undefine prev[w.index];
        undefine next[w.index];
        undefine walk_next[w.index];
        undefine owner[w.index];
        undefine order_seq[w.index];
        linked[w.index] := false;
        unlink_sent[w.index] := false;
        issued[w.index] := false;
        free[w.index] := true;
        -- the unlink moves every walker register that holds the index, the
        -- next link read this cycle included, so no freed handle is followed
        if walker_active & walking then
          if start_cursor = w.index then
            cursor := w.next;
            phase := READ;
            undefine read_next;
            undefine read_seq;
            moved := true;
            if cursor = NULL then end_walk(); end;
          elsif cursor = w.index then
            cursor := w.next;
            moved := true;
            if cursor = NULL then end_walk(); end;
          elsif phase = ISSUE & read_next = w.index then
            read_next := w.next;
          end;
        end;
      case WALK:
        walk_part := w.part;
        walk_seq := w.seq;
        walks_left := walks_left - 1;
        walking := true;
        cursor := w.head;
        phase := READ;
        stalled_cycles := 0;
        if cursor = NULL then end_walk(); end;
      end;
      write_valid := false;
      undefine write_op;
    end;

    -- read stage, after this cycle's write
    if !none then
      r.kind := k;
      r.part := p;
      r.index := x;
      switch k
      case LINK:
        free[x] := false;
        r.seq := next_seq;
        next_seq := next_seq + 1;
        r.count := count[p];
        r.tail := tail[p];
      case UNLINK:
        r.part := owner[x];
        r.count := count[r.part];
        r.prev := prev[x];
        r.next := next[x];
        unlink_sent[x] := true;
      case WALK:
        r.seq := next_seq;
        next_seq := next_seq + 1;
        r.head := head[p];
      end;
      write_op := r;
      write_valid := true;
    end;

    -- progress bound on the walker
    if walking & walker_active & !stall & !moved & !progressed then
      stalled_cycles := stalled_cycles + 1;
    else
      stalled_cycles := 0;
    end;
  end;
endruleset;

invariant "chains well formed"
  forall p: part_t do chain_ok(p) & count[p] = members(p) end;

invariant "free handles unreachable"
  forall i: index_t do free[i] -> (!linked[i] & !(walking & cursor = i)) end;

invariant "walker progresses"
  stalled_cycles < 3;
