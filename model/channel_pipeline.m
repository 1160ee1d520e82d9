-- channel pipeline, release queue and output ordering of one channel, cycle by cycle

-- channel A is sequenced in full; channel B only appends and releases elements, so that
-- it shares the node pool with A
const
  NUM_SEQS: 6;
  MAX_GAP: 2;               -- a wider range is marked lost at once
  MAX_GAPS: 2;              -- a further missing range merges into the last gap
  MAX_COUNT: 3;             -- messages per packet
  NUM_NODES: 6;             -- one per element plus one anchor per channel
  COUNT_MOD: 8;
  MAX_EVENTS: 4;            -- events per run
  STAGE_DEPTH: 2;           -- release staging and delivery-order entries per channel
  B_APPENDS: 1;             -- elements channel B appends per run
  LOST_MAX: 3 * NUM_SEQS;

  FORWARD: true;
  ANCHOR_POOL: true;        -- rule a
  NEW_MARKER: true;         -- rule b
  LOST_BEHIND_GAP: true;    -- rule c
  SNAPSHOT_RECHECK: true;   -- rule d
  RUN_ON: true;             -- rule e
  SNAPSHOT_LOST: true;      -- rule f

type
  seq_t: 0..NUM_SEQS;
  index_t: 0..NUM_SEQS-1;
  node_t: 0..NUM_NODES-1;
  count_t: 0..COUNT_MOD-1;
  gap_t: 0..MAX_GAPS-1;
  gap_count_t: 0..MAX_GAPS;
  lost_t: 0..LOST_MAX;
  owner_t: enum { CHANNEL_A, CHANNEL_B };
  kind_t: enum { PACKET, MARKER, SNAPSHOT_MARKER, OTHER };
  event_kind_t: enum { EV_PACKET, EV_HEARTBEAT, EV_GAP_BOUND, EV_SNAP_BEGIN, EV_SNAP_END };

  item_t: record
    kind: kind_t;
    lo: seq_t;
    hi: seq_t;
  end;

  -- link and contents are undefined while a node is free
  node_rec_t: record
    used: boolean;
    owner: owner_t;
    item: item_t;
    link: node_t;
  end;

  -- an open gap and the held segment behind it, up to the next gap or H
  gap_rec_t: record
    lo: seq_t;
    hi: seq_t;
    count: 0..NUM_NODES;
    head: node_t;
    tail: node_t;
    lost: lost_t;           -- sequences of the markers in the segment
  end;

  -- the state row, written only by the pipeline
  row_t: record
    e: seq_t;
    h: seq_t;
    gap_count: gap_count_t;
    gaps: array [gap_t] of gap_rec_t;
    tail: node_t;
    appends: count_t;
    lost: lost_t;
    snap_active: boolean;
    snap_last: seq_t;
  end;

  event_t: record
    kind: event_kind_t;
    value: seq_t;
    count: 0..MAX_COUNT;
  end;

  stage_t: record
    valid: boolean;
    event: event_t;
    row: row_t;             -- row as read, p2 only
    pops: count_t;          -- release engine pop count as read, p2 only
  end;

  fifo_t: record
    count: 0..STAGE_DEPTH;
    entries: array [0..STAGE_DEPTH-1] of item_t;
  end;

var
  events_left: 0..MAX_EVENTS;
  b_left: 0..B_APPENDS;
  nodes: array [node_t] of node_rec_t;
  row: row_t;
  p1: stage_t;
  p2: stage_t;

  -- release engine
  anchor: node_t;
  pops: count_t;
  anchor_b: node_t;
  pops_b: count_t;

  -- channel B pipeline side
  tail_b: node_t;
  appends_b: count_t;

  -- dfh_out
  delivery: fifo_t;         -- direct deliveries in pipeline order
  staging: fifo_t;          -- popped release elements in flight
  out_next: seq_t;
  snap_floor: seq_t;        -- elements held below it before a snapshot are trimmed
  lost_sent: lost_t;        -- sequences of the lost ranges sent

-- fifos

procedure fifo_push(var f: fifo_t; it: item_t);
begin
  assert f.count < STAGE_DEPTH "fifo overflow";
  f.entries[f.count] := it;
  f.count := f.count + 1;
end;

procedure fifo_pop(var f: fifo_t);
begin
  for i: 0..STAGE_DEPTH-2 do
    if i + 1 < f.count then
      f.entries[i] := f.entries[i + 1];
    endif;
  endfor;
  f.count := f.count - 1;
  undefine f.entries[f.count];
end;

function make_item(kind: kind_t; lo: seq_t; hi: seq_t): item_t;
var it: item_t;
begin
  it.kind := kind;
  it.lo := lo;
  it.hi := hi;
  return it;
end;

function is_lost(it: item_t): boolean;
begin
  return it.kind = MARKER | it.kind = SNAPSHOT_MARKER;
end;

-- node pool

function free_nodes(): 0..NUM_NODES;
var n: 0..NUM_NODES;
begin
  n := 0;
  for i: node_t do
    if !nodes[i].used then n := n + 1; endif;
  endfor;
  return n;
end;

procedure alloc(owner: owner_t; it: item_t; var n: node_t);
var found: boolean;
begin
  found := false;
  for i: node_t do
    if !found & !nodes[i].used then
      n := i;
      found := true;
    endif;
  endfor;
  assert found "node pool empty";
  nodes[n].used := true;
  nodes[n].owner := owner;
  nodes[n].item := it;
  if ANCHOR_POOL then undefine nodes[n].link; endif;
end;

-- without the anchor pool a freed link keeps its contents, as the link RAM would
procedure free_node(n: node_t);
begin
  nodes[n].used := false;
  undefine nodes[n].owner;
  undefine nodes[n].item;
  if ANCHOR_POOL then undefine nodes[n].link; endif;
end;

-- pipeline writes: release queue tail and held segments

procedure append(var r: row_t; it: item_t);
var n: node_t;
begin
  alloc(CHANNEL_A, it, n);
  nodes[r.tail].link := n;
  r.tail := n;
  r.appends := (r.appends + 1) % COUNT_MOD;
end;

procedure segment_clear(var g: gap_rec_t);
begin
  g.count := 0;
  undefine g.head;
  undefine g.tail;
  g.lost := 0;
end;

procedure hold(var r: row_t; g: gap_t; it: item_t; at_head: boolean);
var n: node_t;
begin
  alloc(CHANNEL_A, it, n);
  if r.gaps[g].count = 0 then
    r.gaps[g].head := n;
    r.gaps[g].tail := n;
  elsif at_head then
    nodes[n].link := r.gaps[g].head;
    r.gaps[g].head := n;
  else
    nodes[r.gaps[g].tail].link := n;
    r.gaps[g].tail := n;
  endif;
  r.gaps[g].count := r.gaps[g].count + 1;
  if it.kind = MARKER then
    r.gaps[g].lost := r.gaps[g].lost + it.hi - it.lo;
  endif;
end;

-- its packets are freed unread, and LOST takes back its markers
procedure discard(var r: row_t; g: gap_t);
var n: node_t;
var next: node_t;
begin
  if r.gaps[g].count > 0 then
    n := r.gaps[g].head;
    for k: 0..NUM_NODES-1 do
      if k < r.gaps[g].count then
        if k + 1 < r.gaps[g].count then
          next := nodes[n].link;
          free_node(n);
          n := next;
        else
          free_node(n);
        endif;
      endif;
    endfor;
  endif;
  r.lost := r.lost - r.gaps[g].lost;
  segment_clear(r.gaps[g]);
end;

-- segment of gap source joins the end of the segment of gap target
procedure join(var r: row_t; target: gap_t; source: gap_t);
begin
  if r.gaps[source].count > 0 then
    if r.gaps[target].count = 0 then
      r.gaps[target].head := r.gaps[source].head;
    else
      nodes[r.gaps[target].tail].link := r.gaps[source].head;
    endif;
    r.gaps[target].tail := r.gaps[source].tail;
    r.gaps[target].count := r.gaps[target].count + r.gaps[source].count;
    r.gaps[target].lost := r.gaps[target].lost + r.gaps[source].lost;
  endif;
  segment_clear(r.gaps[source]);
end;

-- the first gap closed, so its segment joins the release queue
procedure splice(var r: row_t; g: gap_t);
begin
  if r.gaps[g].count > 0 then
    nodes[r.tail].link := r.gaps[g].head;
    r.tail := r.gaps[g].tail;
    r.appends := (r.appends + r.gaps[g].count) % COUNT_MOD;
  endif;
  segment_clear(r.gaps[g]);
end;

-- the segment of gap g moves to where the data below the gap ends
procedure join_below(var r: row_t; g: gap_t; source: gap_t);
begin
  if g = 0 then
    splice(r, source);
  else
    join(r, g - 1, source);
  endif;
end;

procedure remove_gap(var r: row_t; g: gap_t);
begin
  for i: gap_t do
    if i >= g & i + 1 < r.gap_count then
      r.gaps[i] := r.gaps[i + 1];
    endif;
  endfor;
  r.gap_count := r.gap_count - 1;
  undefine r.gaps[r.gap_count];
end;

procedure open_gap(var r: row_t; lo: seq_t; hi: seq_t);
begin
  r.gaps[r.gap_count].lo := lo;
  r.gaps[r.gap_count].hi := hi;
  segment_clear(r.gaps[r.gap_count]);
  r.gap_count := r.gap_count + 1;
end;

procedure set_frontier(var r: row_t);
begin
  if r.gap_count > 0 then
    r.e := r.gaps[0].lo;
  else
    r.e := r.h;
  endif;
end;

-- an item at the frontier goes out directly only while the release queue is empty
procedure at_frontier(var r: row_t; queue_empty: boolean; it: item_t);
begin
  if queue_empty & delivery.count < STAGE_DEPTH then
    fifo_push(delivery, it);
  else
    append(r, it);
  endif;
end;

-- an item that ends where gap g starts
procedure below_gap(var r: row_t; queue_empty: boolean; g: gap_t; it: item_t);
begin
  if g = 0 then
    at_frontier(r, queue_empty, it);
  else
    hold(r, g - 1, it, false);
  endif;
end;

-- an item that starts at H
procedure at_high(var r: row_t; queue_empty: boolean; it: item_t);
begin
  if r.gap_count > 0 then
    hold(r, r.gap_count - 1, it, false);
  else
    at_frontier(r, queue_empty, it);
  endif;
end;

-- a range [lo, hi) above H that is marked lost at once
procedure lost_range(var r: row_t; queue_empty: boolean; lo: seq_t; hi: seq_t);
begin
  if r.gap_count > 0 & LOST_BEHIND_GAP then
    hold(r, r.gap_count - 1, make_item(MARKER, lo, hi), false);
  elsif !NEW_MARKER & !queue_empty & nodes[r.tail].item.kind = MARKER & nodes[r.tail].item.hi = lo then
    -- extend the queued marker at the tail
    nodes[r.tail].item.hi := hi;
  else
    at_frontier(r, queue_empty, make_item(MARKER, lo, hi));
  endif;
  r.lost := r.lost + hi - lo;
end;

-- the missing range [H, n)
procedure missing(var r: row_t; queue_empty: boolean; n: seq_t);
begin
  if n > r.h + MAX_GAP then
    lost_range(r, queue_empty, r.h, n);
  elsif r.gap_count < MAX_GAPS then
    open_gap(r, r.h, n);
  else
    discard(r, r.gap_count - 1);
    r.gaps[r.gap_count - 1].hi := n;
  endif;
  r.h := n;
end;

-- a packet [s, e) that overlaps gap j, kept from lo up to hi
procedure fill(var r: row_t; queue_empty: boolean; j: gap_t; s: index_t; e: seq_t);
var lo: seq_t;
var hi: seq_t;
var k: gap_t;
var seg_end: seq_t;
var running: boolean;
var through: boolean;
var bottom: boolean;
var top: boolean;
var first_removed: 0..MAX_GAPS;
var last_removed: -1..MAX_GAPS;
var it: item_t;
begin
  lo := s;
  if r.gaps[j].lo > lo then lo := r.gaps[j].lo; endif;
  bottom := lo > r.gaps[j].lo;

  -- a split needs a record of its own
  if bottom & e < r.gaps[j].hi & r.gap_count = MAX_GAPS then return; endif;

  -- run through every segment covered whole
  k := j;
  running := true;
  through := false;
  for i: gap_t do
    if running & i >= j & i < r.gap_count then
      k := i;
      if e < r.gaps[i].hi then
        through := false;
        running := false;
      else
        if i + 1 < r.gap_count then
          seg_end := r.gaps[i + 1].lo;
        else
          seg_end := r.h;
        endif;
        if RUN_ON & e >= seg_end then
          through := true;
          if !(i + 1 < r.gap_count & e > r.gaps[i + 1].lo) then running := false; endif;
        else
          through := false;
          running := false;
        endif;
      endif;
    endif;
  endfor;
  top := e < r.gaps[k].hi;

  for i: gap_t do
    if i >= j & (i < k | (i = k & through)) then discard(r, i); endif;
  endfor;
  if top | through then
    hi := e;
  else
    hi := r.gaps[k].hi;
  endif;
  it := make_item(PACKET, lo, hi);

  if bottom & top & j = k then
    -- split, the upper part takes the segment
    for t: gap_t do
      if r.gap_count - 1 - t > j then
        r.gaps[r.gap_count - t] := r.gaps[r.gap_count - 1 - t];
      endif;
    endfor;
    r.gaps[j + 1] := r.gaps[j];
    r.gaps[j + 1].lo := e;
    r.gaps[j].hi := lo;
    segment_clear(r.gaps[j]);
    hold(r, j, it, false);
    r.gap_count := r.gap_count + 1;
  else
    if bottom then
      r.gaps[j].hi := lo;
      if k = j then
        hold(r, j, it, true);
      else
        hold(r, j, it, false);
        if !top & !through then join(r, j, k); endif;
      endif;
      first_removed := j + 1;
    else
      below_gap(r, queue_empty, j, it);
      if !top & !through then join_below(r, j, k); endif;
      first_removed := j;
    endif;
    if top then
      r.gaps[k].lo := e;
      last_removed := k - 1;
    else
      last_removed := k;
    endif;
    for t: gap_t do
      if first_removed + t <= last_removed then remove_gap(r, first_removed); endif;
    endfor;
  endif;

  if through & e > r.h then r.h := e; endif;
end;

procedure decide_packet(var r: row_t; queue_empty: boolean; s: index_t; e: seq_t);
var found: boolean;
var j: gap_t;
begin
  found := false;
  for i: gap_t do
    if !found & i < r.gap_count & r.gaps[i].lo < e & r.gaps[i].hi > s then
      j := i;
      found := true;
    endif;
  endfor;

  if found then
    fill(r, queue_empty, j, s, e);
  elsif e > r.h then
    if s > r.h then missing(r, queue_empty, s); endif;
    at_high(r, queue_empty, make_item(PACKET, r.h, e));
    r.h := e;
  endif;
  -- otherwise a duplicate
end;

-- gap g becomes a marker in place and its segment follows it
procedure gap_bound(var r: row_t; queue_empty: boolean; g: gap_t);
begin
  r.lost := r.lost + r.gaps[g].hi - r.gaps[g].lo;
  below_gap(r, queue_empty, g, make_item(MARKER, r.gaps[g].lo, r.gaps[g].hi));
  join_below(r, g, g);
  remove_gap(r, g);
end;

-- sequences below c of the markers held behind gap g
function lost_below(r: row_t; g: gap_t; c: seq_t): lost_t;
var n: node_t;
var sum: lost_t;
begin
  sum := 0;
  for k: 0..NUM_NODES-1 do
    if k < r.gaps[g].count then
      if k = 0 then
        n := r.gaps[g].head;
      else
        n := nodes[n].link;
      endif;
      if nodes[n].item.kind = MARKER & nodes[n].item.lo < c then
        if nodes[n].item.hi < c then
          sum := sum + nodes[n].item.hi - nodes[n].item.lo;
        else
          sum := sum + c - nodes[n].item.lo;
        endif;
      endif;
    endif;
  endfor;
  return sum;
end;

procedure snapshot_end(var r: row_t; queue_empty: boolean);
var c: seq_t;
begin
  c := r.snap_last + 1;
  if !SNAPSHOT_RECHECK | c > r.e then
    at_frontier(r, queue_empty, make_item(SNAPSHOT_MARKER, r.e, c));
    r.lost := r.lost + c - r.e;

    -- held data below C is trimmed at release
    for t: gap_t do
      if r.gap_count > 0 then
        if r.gaps[0].hi <= c then
          if SNAPSHOT_LOST then r.lost := r.lost - lost_below(r, 0, c); endif;
          splice(r, 0);
          remove_gap(r, 0);
        endif;
      endif;
    endfor;
    if r.gap_count > 0 then
      if r.gaps[0].lo < c then r.gaps[0].lo := c; endif;
    endif;
    if r.h < c then r.h := c; endif;
  endif;
  r.snap_active := false;
  undefine r.snap_last;
end;

procedure decide(var r: row_t; queue_empty: boolean; ev: event_t);
begin
  switch ev.kind
  case EV_PACKET:
    decide_packet(r, queue_empty, ev.value, ev.value + ev.count);
  case EV_HEARTBEAT:
    if ev.value > r.h then missing(r, queue_empty, ev.value); endif;
  case EV_GAP_BOUND:
    if ev.value < r.gap_count then gap_bound(r, queue_empty, ev.value); endif;
  case EV_SNAP_BEGIN:
    -- a snapshot that ends at or below E is skipped
    if ev.value + 1 > r.e & !r.snap_active then
      r.snap_active := true;
      r.snap_last := ev.value;
    endif;
  case EV_SNAP_END:
    if r.snap_active then snapshot_end(r, queue_empty); endif;
  endswitch;
  set_frontier(r);
end;

-- the trimming rule sequence by sequence. From the first message in a gap, every message
-- in a gap or above H is kept up to a held segment that the packet covers only in part
function in_gap(r: row_t; m: index_t): boolean;
var result: boolean;
begin
  result := false;
  for i: gap_t do
    if i < r.gap_count then
      if m >= r.gaps[i].lo & m < r.gaps[i].hi then result := true; endif;
    endif;
  endfor;
  return result;
end;

function segment_covered(r: row_t; m: index_t; e: seq_t): boolean;
var owner: gap_t;
var seg_end: seq_t;
begin
  for i: gap_t do
    if i < r.gap_count then
      if r.gaps[i].hi <= m then owner := i; endif;
    endif;
  endfor;
  if owner + 1 < r.gap_count then
    seg_end := r.gaps[owner + 1].lo;
  else
    seg_end := r.h;
  endif;
  return seg_end <= e;
end;

procedure check_fill(b: row_t; a: row_t; s: index_t; e: seq_t);
var kept: array [index_t] of boolean;
var started: boolean;
var running: boolean;
var split_refused: boolean;
begin
  started := false;
  running := true;
  for m: index_t do
    kept[m] := false;
    if m >= s & m < e & running then
      if in_gap(b, m) then
        started := true;
        kept[m] := true;
      elsif started then
        if m >= b.h then
          kept[m] := true;
        elsif !segment_covered(b, m, e) then
          running := false;
        endif;
      endif;
    endif;
  endfor;

  split_refused := false;
  for i: gap_t do
    if i < b.gap_count then
      if b.gaps[i].lo < s & e < b.gaps[i].hi & b.gap_count = MAX_GAPS then split_refused := true; endif;
    endif;
  endfor;
  if split_refused then
    for m: index_t do kept[m] := false; endfor;
    running := false;
  endif;

  if started | e <= b.h then
    for m: index_t do
      if m < b.h then
        assert in_gap(a, m) = (in_gap(b, m) & !kept[m]) "fill takes other messages than the trimming rule";
      elsif kept[m] then
        assert m < a.h & !in_gap(a, m) "message above H not kept";
      endif;
    endfor;
    if started & running & e > b.h then
      assert a.h = e "H not moved to the end of a packet that runs above it";
    else
      assert a.h = b.h "H moved by a fill that stops below it";
    endif;
  endif;
end;

-- dfh_out side checks

procedure emit(it: item_t);
var lo: seq_t;
begin
  lo := it.lo;
  if it.kind != SNAPSHOT_MARKER & lo < snap_floor then
    -- held before the snapshot, trimmed or dropped
    if it.hi <= snap_floor then return; endif;
    lo := snap_floor;
  endif;
  assert lo = out_next "element out of order, lost or duplicated";
  assert lo < it.hi "empty element";
  out_next := it.hi;
  if is_lost(it) then lost_sent := lost_sent + it.hi - lo; endif;
  if it.kind = SNAPSHOT_MARKER then snap_floor := it.hi; endif;
end;

startstate
begin
  events_left := MAX_EVENTS;
  b_left := B_APPENDS;
  for i: node_t do free_node(i); endfor;
  undefine row;
  row.e := 0;
  row.h := 0;
  row.gap_count := 0;
  row.appends := 0;
  row.lost := 0;
  row.snap_active := false;

  -- each channel starts with its own anchor node
  alloc(CHANNEL_A, make_item(OTHER, 0, 0), row.tail);
  anchor := row.tail;
  pops := 0;
  alloc(CHANNEL_B, make_item(OTHER, 0, 0), tail_b);
  anchor_b := tail_b;
  pops_b := 0;
  appends_b := 0;

  undefine p1;
  p1.valid := false;
  undefine p2;
  p2.valid := false;
  undefine delivery;
  delivery.count := 0;
  undefine staging;
  staging.count := 0;
  out_next := 0;
  snap_floor := 0;
  lost_sent := 0;
end;

-- one pipeline cycle: p2 decides and writes the row, p1 reads it, a new event enters p1

procedure pipeline_cycle(enter: boolean; ev: event_t);
var decided: row_t;
var wrote: boolean;
begin
  -- with no two nodes free the event is dropped, and a later marker covers its range
  wrote := p2.valid;
  if wrote then
    decided := p2.row;
    if free_nodes() >= 2 then
      decide(decided, p2.row.appends = p2.pops, p2.event);
      if p2.event.kind = EV_PACKET then
        check_fill(p2.row, decided, p2.event.value, p2.event.value + p2.event.count);
      endif;
    endif;
    if FORWARD then row := decided; endif;
  endif;

  if p1.valid then
    p2.valid := true;
    p2.event := p1.event;
    p2.row := row;
    p2.pops := pops;
  else
    undefine p2;
    p2.valid := false;
  endif;

  -- without forwarding the row is written after the read
  if !FORWARD & wrote then row := decided; endif;

  if enter then
    events_left := events_left - 1;
    p1.valid := true;
    p1.event := ev;
  else
    undefine p1;
    p1.valid := false;
  endif;
end;

rule "idle cycle"
  p1.valid | p2.valid
==>
var ev: event_t;
begin
  undefine ev;
  pipeline_cycle(false, ev);
end;

-- events below E or H at entry are left out, because E and H never fall and such an
-- event changes nothing
ruleset s: index_t; c: 1..MAX_COUNT do
  rule "packet"
    events_left > 0 & s + c <= NUM_SEQS & s + c > row.e
  ==>
  var ev: event_t;
  begin
    ev.kind := EV_PACKET;
    ev.value := s;
    ev.count := c;
    pipeline_cycle(true, ev);
  end;
end;

ruleset s: index_t do
  rule "snapshot begin"
    events_left > 0 & s + 1 > row.e
  ==>
  var ev: event_t;
  begin
    ev.kind := EV_SNAP_BEGIN;
    ev.value := s;
    undefine ev.count;
    pipeline_cycle(true, ev);
  end;
end;

ruleset v: 1..NUM_SEQS do
  rule "heartbeat"
    events_left > 0 & v > row.h
  ==>
  var ev: event_t;
  begin
    ev.kind := EV_HEARTBEAT;
    ev.value := v;
    undefine ev.count;
    pipeline_cycle(true, ev);
  end;
end;

ruleset g: gap_t do
  rule "gap bound"
    events_left > 0
  ==>
  var ev: event_t;
  begin
    ev.kind := EV_GAP_BOUND;
    ev.value := g;
    undefine ev.count;
    pipeline_cycle(true, ev);
  end;
end;

rule "snapshot end"
  events_left > 0
==>
var ev: event_t;
begin
  ev.kind := EV_SNAP_END;
  ev.value := 0;
  undefine ev.count;
  pipeline_cycle(true, ev);
end;

-- the run ends here, and liveness checks what is left
rule "end of run"
  events_left = 0
==>
begin
end;

-- release engine: follows the anchor's link only while pops are below appends, and pops a
-- channel only when none of its direct deliveries is outstanding
rule "release pop"
  pops != row.appends & delivery.count = 0 & staging.count < STAGE_DEPTH
==>
var next: node_t;
begin
  assert !isundefined(nodes[anchor].link) "anchor link not written";
  next := nodes[anchor].link;
  assert nodes[next].used & nodes[next].owner = CHANNEL_A "link leads out of the channel";
  fifo_push(staging, nodes[next].item);
  pops := (pops + 1) % COUNT_MOD;
  if ANCHOR_POOL then
    free_node(anchor);
  else
    free_node(next);
  endif;
  anchor := next;
end;

rule "channel B appends"
  b_left > 0 & appends_b = pops_b & free_nodes() >= 3
==>
var n: node_t;
begin
  b_left := b_left - 1;
  alloc(CHANNEL_B, make_item(OTHER, 0, 0), n);
  nodes[tail_b].link := n;
  tail_b := n;
  appends_b := (appends_b + 1) % COUNT_MOD;
end;

rule "channel B pops"
  pops_b != appends_b
==>
var next: node_t;
begin
  assert !isundefined(nodes[anchor_b].link) "anchor link of B not written";
  next := nodes[anchor_b].link;
  assert nodes[next].used & nodes[next].owner = CHANNEL_B "link of B leads out of its channel";
  pops_b := (pops_b + 1) % COUNT_MOD;
  if ANCHOR_POOL then
    free_node(anchor_b);
  else
    free_node(next);
  endif;
  anchor_b := next;
end;

-- dfh_out: a direct delivery waits for the popped elements in flight
rule "send release element"
  staging.count > 0
==>
begin
  emit(staging.entries[0]);
  fifo_pop(staging);
end;

rule "send direct delivery"
  delivery.count > 0 & staging.count = 0
==>
begin
  emit(delivery.entries[0]);
  fifo_pop(delivery);
end;

-- properties

function gaps_ordered(r: row_t): boolean;
var ok: boolean;
begin
  if r.gap_count = 0 then return r.e = r.h; endif;
  ok := r.e = r.gaps[0].lo & r.gaps[r.gap_count - 1].hi <= r.h;
  for i: gap_t do
    if i < r.gap_count then
      if r.gaps[i].lo >= r.gaps[i].hi then ok := false; endif;
      if i + 1 < r.gap_count then
        if r.gaps[i].hi > r.gaps[i + 1].lo then ok := false; endif;
      endif;
    endif;
  endfor;
  return ok;
end;

-- the elements behind each gap run from its end to the next gap or H without a hole
function segments_tile(r: row_t): boolean;
var ok: boolean;
var n: node_t;
var next_lo: seq_t;
var seg_end: seq_t;
var lost: lost_t;
begin
  ok := true;
  for g: gap_t do
    if ok & g < r.gap_count then
      next_lo := r.gaps[g].hi;
      lost := 0;
      if g + 1 < r.gap_count then
        seg_end := r.gaps[g + 1].lo;
      else
        seg_end := r.h;
      endif;
      for k: 0..NUM_NODES-1 do
        if ok & k < r.gaps[g].count then
          if k = 0 then
            n := r.gaps[g].head;
          elsif isundefined(nodes[n].link) then
            ok := false;
          else
            n := nodes[n].link;
          endif;
          if ok then
            if !nodes[n].used then
              ok := false;
            elsif nodes[n].owner != CHANNEL_A then
              ok := false;
            elsif nodes[n].item.kind != PACKET & nodes[n].item.kind != MARKER then
              ok := false;
            elsif nodes[n].item.lo != next_lo | nodes[n].item.hi <= next_lo then
              ok := false;
            else
              next_lo := nodes[n].item.hi;
              if nodes[n].item.kind = MARKER then
                lost := lost + nodes[n].item.hi - nodes[n].item.lo;
              endif;
            endif;
          endif;
        endif;
      endfor;
      if ok & r.gaps[g].count > 0 then
        ok := n = r.gaps[g].tail;
      endif;
      ok := ok & next_lo = seg_end & lost = r.gaps[g].lost;
    endif;
  endfor;
  return ok;
end;

-- lost sequences that an item will send, trimmed as emit trims it
procedure count_lost(it: item_t; var floor: seq_t; var sum: 0..4 * LOST_MAX);
begin
  if it.kind = SNAPSHOT_MARKER then
    sum := sum + it.hi - it.lo;
    floor := it.hi;
  elsif it.kind = MARKER then
    if it.lo >= floor then
      sum := sum + it.hi - it.lo;
    elsif it.hi > floor then
      sum := sum + it.hi - floor;
    endif;
  endif;
end;

-- lost sequences sent, on their way out, queued and held, in the order they will leave
function lost_balanced(): boolean;
var sum: 0..4 * LOST_MAX;
var floor: seq_t;
var n: node_t;
var queued: count_t;
var broken: boolean;
begin
  sum := lost_sent;
  floor := snap_floor;
  for i: 0..STAGE_DEPTH-1 do
    if i < staging.count then count_lost(staging.entries[i], floor, sum); endif;
  endfor;
  for i: 0..STAGE_DEPTH-1 do
    if i < delivery.count then count_lost(delivery.entries[i], floor, sum); endif;
  endfor;
  queued := (row.appends + COUNT_MOD - pops) % COUNT_MOD;
  n := anchor;
  broken := false;
  for k: 0..NUM_NODES-1 do
    if k < queued & !broken then
      if isundefined(nodes[n].link) then
        broken := true;
      else
        n := nodes[n].link;
        if !nodes[n].used then
          broken := true;
        elsif nodes[n].owner != CHANNEL_A then
          broken := true;
        else
          count_lost(nodes[n].item, floor, sum);
        endif;
      endif;
    endif;
  endfor;
  for g: gap_t do
    if g < row.gap_count then sum := sum + row.gaps[g].lost; endif;
  endfor;

  -- a broken queue is left to the checks of the release engine, which follows it
  return broken | row.lost = sum;
end;

invariant "released below the frontier"
  out_next <= row.e;

invariant "gaps in order between E and H"
  gaps_ordered(row);

invariant "held segment only behind a gap"
  forall g: gap_t do g >= row.gap_count -> isundefined(row.gaps[g].count) endforall;

invariant "held segments tile the space between gaps"
  segments_tile(row);

invariant "LOST equals the lost ranges made and not discarded"
  lost_balanced();

liveness "everything decided is sent"
  !p1.valid & !p2.valid & pops = row.appends & delivery.count = 0 & staging.count = 0
  & out_next = row.e;
