-- gap recovery for two channels with two gaps each

-- channel 0 runs the whole protocol, and the other channel is reduced to its use of
-- the shared record pool, which it takes and returns at any time
const
  NUM_CHANNELS: 1;          -- channels modelled in full
  OTHER_GAPS: 2;            -- gaps of the other channel
  NUM_SEQS: 3;              -- sequences per session
  NUM_SESSIONS: 2;
  MAX_GAPS: 2;              -- gaps per channel
  NUM_RECORDS: 3;           -- gap record pool shared by the channels
  LINE_WAIT: 1;
  BACKOFF: 1;               -- first retry wait, doubled per retry
  RETRY_LIMIT: 1;
  SHORT_BOUND: 3;           -- ends a gap before its last retry is due
  LONG_BOUND: 5;            -- lets the retry limit end a gap
  NUM_TAGS: 3;
  CHECK_TAG: true;

type
  channel_t: 0..NUM_CHANNELS-1;
  seq_t: 0..NUM_SEQS;
  index_t: 0..NUM_SEQS-1;
  session_t: 0..NUM_SESSIONS-1;
  slot_t: 0..MAX_GAPS-1;
  count_t: 0..MAX_GAPS;
  tag_t: 0..NUM_TAGS-1;
  time_t: 0..7;
  phase_t: enum { WAITING, REQUESTING, LOST };

  -- every field of a free slot is undefined
  gap_t: record
    lo: seq_t;
    hi: seq_t;
    phase: phase_t;
    retries: 0..RETRY_LIMIT;
    age: time_t;
    deadline: time_t;       -- undefined while its expiry is in flight, and once lost
    tag: tag_t;
  end;

  channel_state_t: record
    bound: time_t;

    -- the network: which live packets were sent, and which replies the server owes
    pub_session: session_t;
    live_sent: array [session_t] of array [index_t] of boolean;
    reply_owed: array [session_t] of array [index_t] of boolean;

    -- state row
    session: session_t;
    e: seq_t;
    h: seq_t;
    num_gaps: count_t;
    gaps: array [slot_t] of gap_t;
    held: array [index_t] of boolean;
    event_valid: boolean;
    event_tag: tag_t;

    -- what the host has received
    out_session: session_t;
    out_next: seq_t;
  end;

var
  ch: array [channel_t] of channel_state_t;
  other_gaps: 0..OTHER_GAPS;
  free_records: 0..NUM_RECORDS;

function bound_of(c: channel_t): time_t;
begin
  return ch[c].bound;
end;

function min_time(a: time_t; b: time_t): time_t;
begin
  if a < b then return a; else return b; endif;
end;

-- host side checks

procedure emit(c: channel_t; lo: seq_t; hi: seq_t);
begin
  assert ch[c].out_session = ch[c].session "release from a stale session";
  assert ch[c].out_next = lo "release out of order or twice";
  assert lo < hi "empty release";
  ch[c].out_next := hi;
end;

procedure emit_session_start(c: channel_t; s: session_t);
begin
  assert s != ch[c].out_session "session start for the running session";
  ch[c].out_session := s;
  ch[c].out_next := 0;
end;

-- gap list

procedure remove_gap(c: channel_t; g: slot_t);
begin
  if g = 0 & ch[c].num_gaps = 2 then
    ch[c].gaps[0] := ch[c].gaps[1];
  endif;
  undefine ch[c].gaps[ch[c].num_gaps - 1];
  ch[c].num_gaps := ch[c].num_gaps - 1;
  free_records := free_records + 1;
end;

-- the smallest tag held by no gap and no expiry in flight
procedure new_tag(c: channel_t; var t: tag_t);
var used: boolean;
var found: boolean;
begin
  found := false;
  for candidate: tag_t do
    used := ch[c].event_valid & ch[c].event_tag = candidate;
    for i: slot_t do
      if i < ch[c].num_gaps then
        used := used | ch[c].gaps[i].tag = candidate;
      endif;
    endfor;
    if !used & !found then
      t := candidate;
      found := true;
    endif;
  endfor;
  assert found "no timer tag free";
end;

procedure open_gap(c: channel_t; lo: seq_t; hi: seq_t);
var g: slot_t;
var t: tag_t;
begin
  new_tag(c, t);
  g := ch[c].num_gaps;
  ch[c].gaps[g].lo := lo;
  ch[c].gaps[g].hi := hi;
  ch[c].gaps[g].phase := WAITING;
  ch[c].gaps[g].retries := 0;
  ch[c].gaps[g].age := 0;
  ch[c].gaps[g].deadline := min_time(LINE_WAIT, bound_of(c));
  ch[c].gaps[g].tag := t;
  ch[c].num_gaps := ch[c].num_gaps + 1;
  free_records := free_records - 1;
end;

-- move the frontier over held packets and lost gaps up to the first open gap
procedure release(c: channel_t);
var done: boolean;
begin
  done := false;
  while !done do
    if ch[c].num_gaps > 0 & ch[c].gaps[0].lo = ch[c].e then
      if ch[c].gaps[0].phase = LOST then
        emit(c, ch[c].gaps[0].lo, ch[c].gaps[0].hi);
        ch[c].e := ch[c].gaps[0].hi;
        remove_gap(c, 0);
      else
        done := true;
      endif;
    elsif ch[c].e < ch[c].h then
      assert ch[c].held[ch[c].e] "hole below H outside every gap";
      emit(c, ch[c].e, ch[c].e + 1);
      ch[c].held[ch[c].e] := false;
      ch[c].e := ch[c].e + 1;
    else
      done := true;
    endif;
  endwhile;
end;

procedure make_lost(c: channel_t; g: slot_t);
begin
  ch[c].gaps[g].phase := LOST;
  undefine ch[c].gaps[g].retries;
  undefine ch[c].gaps[g].age;
  undefine ch[c].gaps[g].deadline;
end;

-- the range [H, hi) was never seen
procedure extend_high(c: channel_t; hi: seq_t);
var last: slot_t;
begin
  if hi > ch[c].h then
    if ch[c].num_gaps < MAX_GAPS & free_records > 0 then
      open_gap(c, ch[c].h, hi);
    elsif ch[c].num_gaps > 0 then
      -- no record, so the last gap takes the range and the segment behind it is discarded
      last := ch[c].num_gaps - 1;
      for s: index_t do
        if s >= ch[c].gaps[last].hi & s < ch[c].h then
          ch[c].held[s] := false;
        endif;
      endfor;
      ch[c].gaps[last].hi := hi;
    else
      emit(c, ch[c].h, hi);
      ch[c].e := hi;
    endif;
    ch[c].h := hi;
  endif;
end;

-- requests of at most MAX_COUNT, each answered or lost as a whole or in part
procedure send_requests(c: channel_t; g: slot_t);
begin
  assert ch[c].gaps[g].hi <= NUM_SEQS "request for a sequence never published";
  for s: index_t do
    if s >= ch[c].gaps[g].lo & s < ch[c].gaps[g].hi then
      ch[c].reply_owed[ch[c].session][s] := true;
    endif;
  endfor;
end;

-- restart policy: old gaps become markers in order and held data is released
procedure restart(c: channel_t; s: session_t);
begin
  for i: slot_t do
    if i < ch[c].num_gaps then
      make_lost(c, i);
    endif;
  endfor;
  release(c);
  assert ch[c].num_gaps = 0 & ch[c].e = ch[c].h "restart left state behind";
  emit_session_start(c, s);
  ch[c].session := s;
  ch[c].e := 0;
  ch[c].h := 0;
end;

procedure accept(c: channel_t; s: seq_t; is_reply: boolean);
var g: slot_t;
var found: boolean;
var t: tag_t;
begin
  found := false;
  for i: slot_t do
    if !found & i < ch[c].num_gaps then
      if s >= ch[c].gaps[i].lo & s < ch[c].gaps[i].hi then
        found := true;
        g := i;
      endif;
    endif;
  endfor;

  if s < ch[c].e | (s < ch[c].h & ch[c].held[s]) then
    -- duplicate or late reply
  elsif found then
    if ch[c].gaps[g].phase = LOST then
      -- already inside a marker
    elsif s = ch[c].gaps[g].lo & s + 1 = ch[c].gaps[g].hi then
      ch[c].held[s] := true;
      remove_gap(c, g);
      release(c);
    elsif s = ch[c].gaps[g].lo then
      ch[c].held[s] := true;
      ch[c].gaps[g].lo := s + 1;
      release(c);
    elsif s + 1 = ch[c].gaps[g].hi then
      ch[c].held[s] := true;
      ch[c].gaps[g].hi := s;
    elsif ch[c].num_gaps < MAX_GAPS & free_records > 0 then
      -- split, the upper part takes a new record with the same timers
      new_tag(c, t);
      ch[c].gaps[1] := ch[c].gaps[0];
      ch[c].gaps[1].lo := s + 1;
      ch[c].gaps[1].tag := t;
      ch[c].gaps[0].hi := s;
      ch[c].held[s] := true;
      ch[c].num_gaps := 2;
      free_records := free_records - 1;
      if isundefined(ch[c].gaps[0].deadline) then
        -- the expiry in flight stays with the lower part, so the upper part is due at once
        ch[c].gaps[1].deadline := 0;
      endif;
    else
      -- a split with no record free drops the packet and keeps the gap whole
    endif;
  elsif s >= ch[c].h then
    assert !is_reply "reply above the high mark";
    extend_high(c, s);
    if ch[c].num_gaps = 0 then
      emit(c, s, s + 1);
      ch[c].e := s + 1;
    else
      ch[c].held[s] := true;
    endif;
    ch[c].h := s + 1;
  else
    error "sequence below H outside every gap and not held";
  endif;
end;

-- heartbeat when seq is NUM_SEQS
procedure receive(c: channel_t; session: session_t; seq: seq_t; is_reply: boolean);
begin
  if session < ch[c].session then
    -- previous session, stale
    return;
  endif;
  if session > ch[c].session then
    assert !is_reply "reply for a session never requested";
    restart(c, session);
  endif;
  if seq = NUM_SEQS then
    extend_high(c, seq);
  else
    accept(c, seq, is_reply);
  endif;
end;

ruleset long: boolean do
startstate
begin
  free_records := NUM_RECORDS;
  other_gaps := 0;
  for c: channel_t do
    undefine ch[c];
    if long then ch[c].bound := LONG_BOUND; else ch[c].bound := SHORT_BOUND; endif;
    ch[c].pub_session := 0;
    for s: session_t do
      for i: index_t do
        ch[c].live_sent[s][i] := false;
        ch[c].reply_owed[s][i] := false;
      endfor;
    endfor;
    ch[c].session := 0;
    ch[c].e := 0;
    ch[c].h := 0;
    ch[c].num_gaps := 0;
    for i: index_t do ch[c].held[i] := false; endfor;
    ch[c].event_valid := false;
    ch[c].out_session := 0;
    ch[c].out_next := 0;
  endfor;
end;
endruleset;

ruleset c: channel_t do

  -- live line, in any order, each packet at most once; a packet never sent is lost
  ruleset s: session_t; i: index_t do
    rule "live arrives"
      s <= ch[c].pub_session & !ch[c].live_sent[s][i]
    ==>
    begin
      ch[c].live_sent[s][i] := true;
      receive(c, s, i, false);
    end;

    rule "reply arrives"
      ch[c].reply_owed[s][i]
    ==>
    begin
      ch[c].reply_owed[s][i] := false;
      receive(c, s, i, true);
    end;

    rule "reply lost"
      ch[c].reply_owed[s][i]
    ==>
    begin
      ch[c].reply_owed[s][i] := false;
    end;
  endruleset;

  -- the last heartbeat of a session carries its next expected sequence
  rule "heartbeat"
    true
  ==>
  begin
    receive(c, ch[c].pub_session, NUM_SEQS, false);
  end;

  rule "session change"
    ch[c].pub_session + 1 < NUM_SESSIONS
  ==>
  begin
    ch[c].pub_session := ch[c].pub_session + 1;
  end;

  -- timer wheel, one entry per gap for its earliest deadline

  ruleset g: slot_t do
    rule "timer expires"
      g < ch[c].num_gaps & !ch[c].event_valid
      & ch[c].gaps[g].phase != LOST & !isundefined(ch[c].gaps[g].deadline)
      & ch[c].gaps[g].deadline = 0
    ==>
    begin
      ch[c].event_valid := true;
      ch[c].event_tag := ch[c].gaps[g].tag;
      undefine ch[c].gaps[g].deadline;
    end;
  endruleset;

  -- the expiry re-enters the channel pipeline as an event
  rule "expiry event"
    ch[c].event_valid
  ==>
  var found: boolean;
  var g: slot_t;
  var wait: time_t;
  begin
    found := false;
    for i: slot_t do
      if i < ch[c].num_gaps & !found then
        if !CHECK_TAG | ch[c].gaps[i].tag = ch[c].event_tag then
          found := true;
          g := i;
        endif;
      endif;
    endfor;
    ch[c].event_valid := false;
    undefine ch[c].event_tag;

    -- not found: the gap closed after its expiry left the wheel
    if found then
      assert ch[c].gaps[g].phase != LOST & isundefined(ch[c].gaps[g].deadline)
        "expiry for a gap that is not due";
      if ch[c].gaps[g].age >= bound_of(c)
         | (ch[c].gaps[g].phase = REQUESTING & ch[c].gaps[g].retries = RETRY_LIMIT) then
        make_lost(c, g);
        release(c);
      else
        if ch[c].gaps[g].phase = WAITING then
          ch[c].gaps[g].phase := REQUESTING;
          wait := BACKOFF;
        else
          ch[c].gaps[g].retries := ch[c].gaps[g].retries + 1;
          wait := BACKOFF;
          for k := 1 to ch[c].gaps[g].retries do wait := wait * 2; endfor;
        endif;
        send_requests(c, g);
        ch[c].gaps[g].deadline := min_time(wait, bound_of(c) - ch[c].gaps[g].age);
      endif;
    endif;
  end;

end;

-- the other channel

rule "other channel opens a gap"
  other_gaps < OTHER_GAPS & free_records > 0
==>
begin
  other_gaps := other_gaps + 1;
  free_records := free_records - 1;
end;

rule "other channel closes a gap"
  other_gaps > 0
==>
begin
  other_gaps := other_gaps - 1;
  free_records := free_records + 1;
end;

-- time moves only after every due expiry has been handled
rule "tick"
  (forall c: channel_t do
     !ch[c].event_valid
     & forall g: slot_t do
         g >= ch[c].num_gaps | ch[c].gaps[g].phase = LOST | ch[c].gaps[g].deadline > 0
       end
   end)
  & (exists c: channel_t do
       exists g: slot_t do g < ch[c].num_gaps & ch[c].gaps[g].phase != LOST end
     end)
==>
begin
  for c: channel_t do
    for g: slot_t do
      if g < ch[c].num_gaps & ch[c].gaps[g].phase != LOST then
        ch[c].gaps[g].age := ch[c].gaps[g].age + 1;
        ch[c].gaps[g].deadline := ch[c].gaps[g].deadline - 1;
      endif;
    endfor;
  endfor;
end;

-- properties

function records_in_use(): 0..NUM_RECORDS * 2;
var n: 0..NUM_RECORDS * 2;
begin
  n := 0;
  for c: channel_t do n := n + ch[c].num_gaps; endfor;
  return n;
end;

invariant "every open gap within its bound"
  forall c: channel_t do
    forall g: slot_t do
      g >= ch[c].num_gaps | ch[c].gaps[g].phase = LOST | ch[c].gaps[g].age <= bound_of(c)
    end
  end;

invariant "every open gap has a timer or an expiry in flight"
  forall c: channel_t do
    forall g: slot_t do
      g >= ch[c].num_gaps | ch[c].gaps[g].phase = LOST | !isundefined(ch[c].gaps[g].deadline)
      | (ch[c].event_valid & ch[c].event_tag = ch[c].gaps[g].tag)
    end
  end;

invariant "the host has everything below the frontier"
  forall c: channel_t do
    ch[c].out_session = ch[c].session & ch[c].out_next = ch[c].e & ch[c].e <= ch[c].h
  end;

invariant "gaps ordered between E and H"
  forall c: channel_t do
    forall g: slot_t do
      g >= ch[c].num_gaps
      | (ch[c].gaps[g].lo < ch[c].gaps[g].hi & ch[c].gaps[g].hi <= ch[c].h & ch[c].gaps[g].lo >= ch[c].e
         & (g = 0 | ch[c].gaps[0].hi <= ch[c].gaps[g].lo))
    end
  end;

invariant "gap records conserved"
  free_records + records_in_use() + other_gaps = NUM_RECORDS;

liveness "every sequence of the last session is released or marked"
  forall c: channel_t do
    ch[c].out_session = NUM_SESSIONS - 1 & ch[c].out_next = NUM_SEQS
  end;
