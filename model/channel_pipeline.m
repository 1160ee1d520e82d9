-- channel pipeline, release queue and output ordering of one channel, cycle by cycle

-- channel A is sequenced in full; channel B only appends and releases elements, so that
-- it shares the node pool with A
const
  NUM_SEQS: 6;
  MAX_GAP: 1;               -- a wider range is marked lost at once
  NUM_NODES: 5;             -- one per element plus one anchor per channel
  COUNT_MOD: 8;
  MAX_EVENTS: 4;            -- events per run
  STAGE_DEPTH: 2;           -- release staging and delivery-order entries per channel
  B_APPENDS: 2;             -- elements channel B appends per run

  FORWARD: true;
  ANCHOR_POOL: true;        -- rule a
  NEW_MARKER: true;         -- rule b
  LOST_BEHIND_GAP: true;    -- rule c
  SNAPSHOT_RECHECK: true;   -- rule d

type
  seq_t: 0..NUM_SEQS;
  index_t: 0..NUM_SEQS-1;
  node_t: 0..NUM_NODES-1;
  count_t: 0..COUNT_MOD-1;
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

  -- the state row, written only by the pipeline
  row_t: record
    e: seq_t;
    h: seq_t;
    gap_open: boolean;
    gap_lo: seq_t;
    gap_hi: seq_t;
    seg_count: 0..NUM_NODES;
    seg_head: node_t;
    seg_tail: node_t;
    tail: node_t;
    appends: count_t;
    held: array [index_t] of boolean;
    snap_active: boolean;
    snap_last: seq_t;
  end;

  event_t: record
    kind: event_kind_t;
    value: seq_t;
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

-- pipeline writes: release queue tail and held segment

procedure append(var r: row_t; it: item_t);
var n: node_t;
begin
  alloc(CHANNEL_A, it, n);
  nodes[r.tail].link := n;
  r.tail := n;
  r.appends := (r.appends + 1) % COUNT_MOD;
end;

procedure hold(var r: row_t; it: item_t; at_head: boolean);
var n: node_t;
begin
  alloc(CHANNEL_A, it, n);
  if r.seg_count = 0 then
    r.seg_head := n;
    r.seg_tail := n;
  elsif at_head then
    nodes[n].link := r.seg_head;
    r.seg_head := n;
  else
    nodes[r.seg_tail].link := n;
    r.seg_tail := n;
  endif;
  r.seg_count := r.seg_count + 1;
end;

-- the first gap closed, so its segment joins the release queue
procedure splice(var r: row_t);
begin
  if r.seg_count > 0 then
    nodes[r.tail].link := r.seg_head;
    r.tail := r.seg_tail;
    r.appends := (r.appends + r.seg_count) % COUNT_MOD;
    undefine r.seg_head;
    undefine r.seg_tail;
    r.seg_count := 0;
  endif;
  for i: index_t do r.held[i] := false; endfor;
end;

procedure close_gap(var r: row_t);
begin
  r.gap_open := false;
  undefine r.gap_lo;
  undefine r.gap_hi;
  splice(r);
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

-- a range [lo, hi) above H that is marked lost at once
procedure lost_range(var r: row_t; queue_empty: boolean; lo: seq_t; hi: seq_t);
var tail_item: item_t;
begin
  if r.gap_open & LOST_BEHIND_GAP then
    hold(r, make_item(MARKER, lo, hi), false);
    for i: index_t do
      if i >= lo & i < hi then r.held[i] := true; endif;
    endfor;
  elsif !NEW_MARKER & !queue_empty & nodes[r.tail].item.kind = MARKER & nodes[r.tail].item.hi = lo then
    -- extend the queued marker at the tail
    nodes[r.tail].item.hi := hi;
    if !r.gap_open then r.e := hi; endif;
  else
    at_frontier(r, queue_empty, make_item(MARKER, lo, hi));
    if !r.gap_open then r.e := hi; endif;
  endif;
  r.h := hi;
end;

procedure decide_packet(var r: row_t; queue_empty: boolean; s: index_t);
begin
  if s < r.e | r.held[s] then
    -- duplicate
  elsif r.gap_open & s >= r.gap_lo & s < r.gap_hi then
    if s = r.gap_lo then
      at_frontier(r, queue_empty, make_item(PACKET, s, s + 1));
      if s + 1 = r.gap_hi then
        r.e := r.h;
        close_gap(r);
      else
        r.e := s + 1;
        r.gap_lo := s + 1;
      endif;
    elsif s + 1 = r.gap_hi then
      hold(r, make_item(PACKET, s, s + 1), true);
      r.held[s] := true;
      r.gap_hi := s;
    endif;
  elsif s >= r.h then
    if s > r.h + MAX_GAP then
      lost_range(r, queue_empty, r.h, s);
    elsif s > r.h & !r.gap_open then
      r.gap_open := true;
      r.gap_lo := r.h;
      r.gap_hi := s;
      r.h := s;
    endif;
    if s = r.h then
      if r.gap_open then
        hold(r, make_item(PACKET, s, s + 1), false);
        r.held[s] := true;
      else
        at_frontier(r, queue_empty, make_item(PACKET, s, s + 1));
        r.e := s + 1;
      endif;
      r.h := s + 1;
    endif;
    -- a second gap is not modelled, and the packet is dropped
  else
    error "sequence below H outside the gap and not held";
  endif;
end;

procedure decide(var r: row_t; queue_empty: boolean; ev: event_t);
begin
  switch ev.kind
  case EV_PACKET:
    decide_packet(r, queue_empty, ev.value);
  case EV_HEARTBEAT:
    if ev.value > r.h + MAX_GAP then
      lost_range(r, queue_empty, r.h, ev.value);
    elsif ev.value > r.h & !r.gap_open then
      r.gap_open := true;
      r.gap_lo := r.h;
      r.gap_hi := ev.value;
      r.h := ev.value;
    endif;
  case EV_GAP_BOUND:
    if r.gap_open then
      at_frontier(r, queue_empty, make_item(MARKER, r.gap_lo, r.gap_hi));
      r.e := r.h;
      close_gap(r);
    endif;
  case EV_SNAP_BEGIN:
    -- a snapshot that ends at or below E is skipped
    if ev.value + 1 > r.e & !r.snap_active then
      r.snap_active := true;
      r.snap_last := ev.value;
    endif;
  case EV_SNAP_END:
    if r.snap_active then
      if !SNAPSHOT_RECHECK | r.snap_last + 1 > r.e then
        at_frontier(r, queue_empty, make_item(SNAPSHOT_MARKER, r.e, r.snap_last + 1));
        r.e := r.snap_last + 1;
        if r.h < r.e then r.h := r.e; endif;
        if r.gap_open then
          if r.gap_hi <= r.e then
            -- held data below E is trimmed at release
            r.gap_open := false;
            undefine r.gap_lo;
            undefine r.gap_hi;
            splice(r);
            r.e := r.h;
          else
            r.gap_lo := r.e;
          endif;
        endif;
      endif;
      r.snap_active := false;
      undefine r.snap_last;
    endif;
  endswitch;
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
  row.gap_open := false;
  row.seg_count := 0;
  row.appends := 0;
  row.snap_active := false;
  for i: index_t do row.held[i] := false; endfor;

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

ruleset s: index_t do
  rule "packet"
    events_left > 0
  ==>
  var ev: event_t;
  begin
    ev.kind := EV_PACKET;
    ev.value := s;
    pipeline_cycle(true, ev);
  end;

  rule "snapshot begin"
    events_left > 0
  ==>
  var ev: event_t;
  begin
    ev.kind := EV_SNAP_BEGIN;
    ev.value := s;
    pipeline_cycle(true, ev);
  end;
end;

ruleset v: 1..NUM_SEQS do
  rule "heartbeat"
    events_left > 0
  ==>
  var ev: event_t;
  begin
    ev.kind := EV_HEARTBEAT;
    ev.value := v;
    pipeline_cycle(true, ev);
  end;
end;

rule "gap bound"
  events_left > 0
==>
var ev: event_t;
begin
  ev.kind := EV_GAP_BOUND;
  ev.value := 0;
  pipeline_cycle(true, ev);
end;

rule "snapshot end"
  events_left > 0
==>
var ev: event_t;
begin
  ev.kind := EV_SNAP_END;
  ev.value := 0;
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

invariant "released below the frontier"
  out_next <= row.e;

invariant "held segment only behind a gap"
  row.seg_count = 0 | row.gap_open;

liveness "everything decided is sent"
  !p1.valid & !p2.valid & pops = row.appends & delivery.count = 0 & staging.count = 0
  & out_next = row.e;
