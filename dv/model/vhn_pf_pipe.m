const
  LINE_COUNT: 3;
  WAY_COUNT: 2;
  GENERAL_COUNT: 3;
  QUEUE_DEPTH: 2;

  EVICT_TID: GENERAL_COUNT;
  NO_TID: GENERAL_COUNT + 1;

type
  Line: scalarset(LINE_COUNT);
  Way: 0..WAY_COUNT - 1;
  Tid: 0..GENERAL_COUNT;
  TidOrNone: 0..NO_TID;
  GeneralTid: 0..GENERAL_COUNT - 1;
  QueueIndex: 0..QUEUE_DEPTH - 1;
  QueueCount: 0..QUEUE_DEPTH;

  Kind: enum { READ, WRITEBACK, POSTED_WRITE, EVICTION };
  EntryState: enum { FREE, QUEUED, CHAINED, ISSUE, LOOKUP, WORK, RELEASE_WAIT, ISSUE_UPDATE, UPDATE, HOLD };
  PfOp: enum { OP_LOOKUP, OP_UPDATE };

  WayState: record
    valid: boolean;
    tag: Line;
  end;

  Slot: record
    valid: boolean;
    op: PfOp;
    tid: Tid;
  end;

  -- a lookup carries the ways it read in P1, the reservations it matched in P2
  -- and the ways that updates wrote after its read
  Stage: record
    valid: boolean;
    op: PfOp;
    tid: Tid;
    read: array [Way] of WayState;
    reserved: array [Way] of boolean;
    written: array [Way] of boolean;
  end;

  Entry: record
    state: EntryState;
    kind: Kind;
    line: Line;
    pred: TidOrNone;
    order_pred: TidOrNone;
    hit: boolean;
    way: Way;
    reserved: boolean;
    waiter: TidOrNone;
  end;

var
  sram: array [Way] of WayState;
  enabled: array [Way] of boolean;
  queue: array [QueueIndex] of Slot;
  queue_count: QueueCount;
  p1: Stage;
  p2: Stage;
  p3: Stage;
  entry: array [Tid] of Entry;

  -- abstract holders: some socket caches the line
  cached: array [Line] of boolean;

-- helpers

procedure clear_stage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_slot(var s: Slot);
begin
  undefine s;
  s.valid := false;
end;

function active(t: Tid): boolean;
begin
  return entry[t].state != FREE;
end;

function tail_of(l: Line): TidOrNone;
var
  tail: TidOrNone;
begin
  tail := NO_TID;
  for t: Tid do
    if active(t) & entry[t].state != QUEUED & entry[t].line = l then
      if !exists u: Tid do active(u) & entry[u].pred = t endexists then
        tail := t;
      endif;
    endif;
  endfor;
  return tail;
end;

function last_posted_write(): TidOrNone;
var
  last: TidOrNone;
begin
  last := NO_TID;
  for t: Tid do
    if active(t) & entry[t].kind = POSTED_WRITE then
      if !exists u: Tid do active(u) & entry[u].kind = POSTED_WRITE & entry[u].order_pred = t endexists then
        last := t;
      endif;
    endif;
  endfor;
  return last;
end;

function line_valid(l: Line): boolean;
begin
  return exists w: Way do sram[w].valid & sram[w].tag = l endexists;
end;

-- the lookup now in P1 or P2 will be in P2 or P3 when the next op enters P1
function lookup_ahead(): boolean;
begin
  return (p1.valid & p1.op = OP_LOOKUP) | (p2.valid & p2.op = OP_LOOKUP);
end;

procedure retire(t: Tid);
var
  pred: TidOrNone;
begin
  pred := entry[t].pred;
  for u: Tid do
    if active(u) & u != t & entry[u].pred = t then
      entry[u].pred := pred;
      if pred = NO_TID & entry[u].state = CHAINED then
        entry[u].state := ISSUE;
      endif;
    endif;
    if active(u) & entry[u].order_pred = t then
      entry[u].order_pred := NO_TID;
    endif;
  endfor;

  if t = EVICT_TID then
    alias w: entry[entry[t].waiter] do
      if w.state = RELEASE_WAIT then w.state := ISSUE_UPDATE; endif;
    endalias;
  endif;

  undefine entry[t];
  entry[t].state := FREE;
end;

function waits_for_eviction(t: Tid): boolean;
begin
  return active(EVICT_TID) & entry[EVICT_TID].waiter = t;
end;

-- an eviction not yet at its turn is finished once its victim's way is written
-- invalid, whether it is chained yet or still on its way to the tracker
procedure victim_gone(w: Way; l: Line);
begin
  if active(EVICT_TID) & entry[EVICT_TID].line = l & entry[EVICT_TID].way = w then
    if entry[EVICT_TID].state = QUEUED then
      cover "queued eviction finished by its victim's invalidation" true;
      retire(EVICT_TID);
    elsif entry[EVICT_TID].state = CHAINED then
      cover "chained eviction finished by its victim's invalidation" true;
      retire(EVICT_TID);
    endif;
  endif;
end;

-- lookup decision at P3

function tag_match(s: Stage; l: Line): boolean;
begin
  return exists w: Way do s.read[w].valid & s.read[w].tag = l endexists;
end;

function free_way(s: Stage): boolean;
begin
  return exists w: Way do enabled[w] & !s.read[w].valid & !s.reserved[w] endexists;
end;

function victim_ok(s: Stage; w: Way): boolean;
begin
  return enabled[w] & s.read[w].valid & !s.reserved[w];
end;

function update_in_p1(w: Way): boolean;
begin
  return p1.valid & p1.op = OP_UPDATE & entry[p1.tid].way = w;
end;

function allocates(t: Tid): boolean;
begin
  return entry[t].kind = READ;
end;

function p3_evicts(): boolean;
begin
  if !p3.valid | p3.op != OP_LOOKUP then return false; endif;
  if !allocates(p3.tid) then return false; endif;
  if tag_match(p3, entry[p3.tid].line) | free_way(p3) then return false; endif;
  return !active(EVICT_TID) & exists w: Way do victim_ok(p3, w) endexists;
end;

procedure reset_pipeline();
begin
  for i: QueueIndex do clear_slot(queue[i]); endfor;
  queue_count := 0;
  clear_stage(p1);
  clear_stage(p2);
  clear_stage(p3);
  for t: Tid do
    undefine entry[t];
    entry[t].state := FREE;
  endfor;
end;

-- lines are symmetric, so filling the ways with the first lines stands for every choice
procedure fill_ways(ways: 1..WAY_COUNT);
var
  count: 0..WAY_COUNT;
begin
  count := 0;
  for w: Way do
    undefine sram[w];
    sram[w].valid := false;
  endfor;
  for l: Line do
    cached[l] := false;
    if count < ways then
      sram[count].valid := true;
      sram[count].tag := l;
      cached[l] := true;
      count := count + 1;
    endif;
  endfor;
end;

startstate "two ways, both full"
begin
  for w: Way do enabled[w] := true; endfor;
  fill_ways(2);
  reset_pipeline();
endstartstate;

startstate "one way enabled and full"
begin
  enabled[0] := true;
  enabled[1] := false;
  fill_ways(1);
  reset_pipeline();
endstartstate;

-- tracker: allocation and protocol work

procedure allocate(t: GeneralTid; kind: Kind; l: Line);
var
  pred: TidOrNone;
  order_pred: TidOrNone;
begin
  pred := tail_of(l);
  order_pred := NO_TID;
  if kind = POSTED_WRITE then order_pred := last_posted_write(); endif;
  undefine entry[t];
  entry[t].kind := kind;
  entry[t].line := l;
  entry[t].pred := pred;
  entry[t].order_pred := order_pred;
  entry[t].reserved := false;
  entry[t].waiter := NO_TID;
  if pred = NO_TID then entry[t].state := ISSUE; else entry[t].state := CHAINED; endif;
end;

ruleset t: GeneralTid; l: Line do

  rule "allocate read"
    !active(t)
  ==>
  begin
    allocate(t, READ, l);
  endrule;

  rule "allocate write-back"
    !active(t) & cached[l]
  ==>
  begin
    allocate(t, WRITEBACK, l);
  endrule;

  rule "allocate posted write"
    !active(t)
  ==>
  begin
    allocate(t, POSTED_WRITE, l);
  endrule;

endruleset;

ruleset t: Tid do

  rule "read completes"
    entry[t].state = WORK & entry[t].kind = READ
  ==>
  begin
    cached[entry[t].line] := true;
    if waits_for_eviction(t) then
      entry[t].state := RELEASE_WAIT;
    else
      entry[t].state := ISSUE_UPDATE;
    endif;
  endrule;

  -- a write-back that leaves sharers writes the entry like a read hit, so the
  -- model only has the last holder write back
  rule "write-back completes"
    entry[t].state = WORK & entry[t].kind = WRITEBACK
  ==>
  begin
    cached[entry[t].line] := false;
    if entry[t].hit then
      entry[t].state := ISSUE_UPDATE;
    else
      retire(t);
    endif;
  endrule;

  -- a posted write held for order has already invalidated the holders and cleared the entry
  rule "posted write probes done"
    entry[t].state = WORK & entry[t].kind = POSTED_WRITE
  ==>
  begin
    cached[entry[t].line] := false;
    if entry[t].hit then
      entry[t].state := ISSUE_UPDATE;
    else
      entry[t].state := HOLD;
    endif;
  endrule;

  rule "posted write performed"
    entry[t].state = HOLD & entry[t].order_pred = NO_TID
  ==>
  begin
    retire(t);
  endrule;

  rule "eviction invalidations done"
    entry[t].state = WORK & entry[t].kind = EVICTION
  ==>
  begin
    cached[entry[t].line] := false;
    entry[t].state := ISSUE_UPDATE;
  endrule;

endruleset;

-- the back-invalidation engine hands the victim to the tracker some cycles after P3
rule "eviction chained"
  entry[EVICT_TID].state = QUEUED
==>
var
  pred: TidOrNone;
begin
  pred := tail_of(entry[EVICT_TID].line);
  entry[EVICT_TID].pred := pred;
  if pred = NO_TID then
    entry[EVICT_TID].state := ISSUE;
  else
    entry[EVICT_TID].state := CHAINED;
  endif;
endrule;

-- one clock cycle of the bank; the tracker issues at most one op (issue = NO_TID for none)
ruleset issue: TidOrNone; victim: Way do

  rule "cycle"
    (issue = NO_TID
     | (queue_count < QUEUE_DEPTH
        & (entry[issue].state = ISSUE | entry[issue].state = ISSUE_UPDATE)))
    & (p3_evicts() -> victim_ok(p3, victim))
    & (!p3_evicts() -> victim = 0)
  ==>
  var
    next_p2: Stage;
    next_p3: Stage;
    t: Tid;
    l: Line;
    found: boolean;
    way: Way;
    head_moves: boolean;
  begin
    -- P2: pending-allocation match on the set
    next_p3 := p2;
    if p2.valid & p2.op = OP_LOOKUP then
      for w: Way do
        next_p3.reserved[w] := exists u: Tid do active(u) & entry[u].reserved & entry[u].way = w endexists;
      endfor;
    endif;

    if next_p3.valid & next_p3.op = OP_LOOKUP then
      for w: Way do
        if update_in_p1(w) then next_p3.written[w] := true; endif;
      endfor;
    endif;

    -- P1: read every way for a lookup
    next_p2 := p1;
    if p1.valid & p1.op = OP_LOOKUP then
      for w: Way do
        next_p2.read[w] := sram[w];
        next_p2.written[w] := false;
      endfor;
    endif;

    -- P3: result to the tracker
    if p3.valid & p3.op = OP_LOOKUP then
      t := p3.tid;
      l := entry[t].line;
      assert entry[t].state = LOOKUP "lookup result for an entry not looking up";
      assert tag_match(p3, l) = line_valid(l) "tag match disagrees with the ways";

      found := false;
      for w: Way do
        if p3.read[w].valid & p3.read[w].tag = l then
          way := w;
          found := true;
        endif;
      endfor;

      if found then
        if entry[t].kind = EVICTION then
          assert way = entry[t].way "eviction found its victim in another way";
        endif;
        entry[t].way := way;
        assert sram[entry[t].way].valid & sram[entry[t].way].tag = l "hit way changed under the lookup";
        entry[t].hit := true;
        entry[t].state := WORK;
      elsif !allocates(t) then
        entry[t].hit := false;
        if entry[t].kind = EVICTION then
          retire(t);
        else
          entry[t].state := WORK;
        endif;
      elsif free_way(p3) then
        found := false;
        for w: Way do
          if !found & enabled[w] & !p3.read[w].valid & !p3.reserved[w] then
            way := w;
            found := true;
          endif;
        endfor;
        assert !sram[way].valid "free way is valid";
        assert !exists u: Tid do active(u) & entry[u].reserved & entry[u].way = way endexists
          "free way already reserved";
        entry[t].hit := false;
        entry[t].way := way;
        entry[t].reserved := true;
        entry[t].state := WORK;
      elsif p3_evicts() & (p3.written[victim] | update_in_p1(victim)) then
        -- the victim was read before an update wrote its way, so the choice may be stale
        cover "stale victim replays" true;
        entry[t].state := ISSUE;
      elsif p3_evicts() then
        assert !exists u: Tid do active(u) & entry[u].reserved & entry[u].way = victim endexists
          "victim way already reserved";
        entry[t].hit := false;
        entry[t].way := victim;
        entry[t].reserved := true;
        entry[t].state := WORK;

        undefine entry[EVICT_TID];
        entry[EVICT_TID].kind := EVICTION;
        entry[EVICT_TID].line := p3.read[victim].tag;
        entry[EVICT_TID].way := victim;
        entry[EVICT_TID].waiter := t;
        entry[EVICT_TID].order_pred := NO_TID;
        entry[EVICT_TID].reserved := false;
        entry[EVICT_TID].pred := NO_TID;
        entry[EVICT_TID].state := QUEUED;
      else
        cover "lookup replays" true;
        entry[t].state := ISSUE;
      endif;
    endif;

    -- P1: an update writes its way and frees its reservation
    if p1.valid & p1.op = OP_UPDATE then
      t := p1.tid;
      l := entry[t].line;
      way := entry[t].way;
      assert entry[t].state = UPDATE "update for an entry not updating";
      assert !sram[way].valid | sram[way].tag = l "update overwrites another line";
      if entry[t].kind = READ then
        sram[way].valid := true;
        sram[way].tag := l;
      else
        undefine sram[way];
        sram[way].valid := false;
        victim_gone(way, l);
      endif;
      entry[t].reserved := false;

      if entry[t].kind = POSTED_WRITE then
        entry[t].state := HOLD;
      else
        retire(t);
      endif;
    endif;

    -- P0: a lookup waits while an older lookup of the set is in P2 or P3
    head_moves := queue_count > 0;
    if head_moves & queue[0].op = OP_LOOKUP & lookup_ahead() then
      head_moves := false;
    endif;

    p3 := next_p3;
    p2 := next_p2;
    if head_moves then
      undefine p1;
      p1.valid := true;
      p1.op := queue[0].op;
      p1.tid := queue[0].tid;
      for i: QueueIndex do
        if i < QUEUE_DEPTH - 1 then
          queue[i] := queue[i + 1];
        endif;
      endfor;
      clear_slot(queue[QUEUE_DEPTH - 1]);
      queue_count := queue_count - 1;
    else
      clear_stage(p1);
    endif;

    -- tracker issue into the bank queue
    if issue != NO_TID then
      queue[queue_count].valid := true;
      queue[queue_count].tid := issue;
      if entry[issue].state = ISSUE then
        queue[queue_count].op := OP_LOOKUP;
        entry[issue].state := LOOKUP;
      else
        queue[queue_count].op := OP_UPDATE;
        entry[issue].state := UPDATE;
      endif;
      queue_count := queue_count + 1;
    endif;
  endrule;

endruleset;

invariant "no line in two ways"
  forall w: Way do forall v: Way do
    (w != v & sram[w].valid & sram[v].valid) -> sram[w].tag != sram[v].tag
  endforall endforall;

invariant "every cached line has an entry or an allocation in flight"
  forall l: Line do
    cached[l] ->
      (line_valid(l) | exists t: Tid do active(t) & entry[t].line = l & entry[t].reserved endexists)
  endforall;

invariant "at most one reservation per way"
  forall t: Tid do forall u: Tid do
    (t != u & active(t) & active(u) & entry[t].reserved & entry[u].reserved) -> entry[t].way != entry[u].way
  endforall endforall;

invariant "no allocation into a disabled way"
  forall t: Tid do (active(t) & entry[t].reserved) -> enabled[entry[t].way] endforall;

liveness "tracker drains"
  forall t: Tid do !active(t) endforall & queue_count = 0 & !p1.valid & !p2.valid & !p3.valid;
