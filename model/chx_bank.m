-- Chamonix-DCOH bank cycle model

const
  WAYS: 1;
  LINES: 2;
  REQUEST_ENTRIES: 2;
  ENTRIES: 3;
  LIST_DEPTH: 2;
  OPS_MAX: 2;

  -- Hazard fixes, each switched off to show the hazard.
  VICTIM_BYPASS: true;
  LIVE_RECHECK: true;
  CAM_FOLD: true;
  FREE_HOLD: true;

type
  Line: scalarset(LINES);
  Way: 0..WAYS - 1;
  Entry: 0..ENTRIES - 1;
  Seq: 0..OPS_MAX - 1;
  Val: 0..1;

  OpKind: enum {OP_READ, OP_WRITE};

  Op: record
    kind: OpKind;
    line: Line;
    seq: Seq;
  end;

  WayState: enum {WAY_I, WAY_E, WAY_M, WAY_FP};

  WayEntry: record
    state: WayState;
    line: Line;
    data: Val;
    locked: boolean;
  end;

  EntryState: enum {ENTRY_WAIT, ENTRY_PENDING, ENTRY_FILL, ENTRY_REPLAY, ENTRY_EVICT};

  Tracker: record
    state: EntryState;
    line: Line;
    way: Way;
    op: Op;
    list: array [0..LIST_DEPTH - 1] of Op;
    count: 0..LIST_DEPTH;
    fill: Val;
    issued: boolean;
    fresh: boolean;
  end;

  Source: enum {SRC_NEW, SRC_RETRY, SRC_REPLAY, SRC_FILL, SRC_SNOOP};

  Stage: record
    source: Source;
    op: Op;
    entry: Entry;
    cam: Entry;
  end;

  Victim: record
    line: Line;
    data: Val;
    stale: boolean;
  end;

  Snoop: record
    line: Line;
    issued: boolean;
  end;

  HostEvent: enum {HOST_NONE, HOST_FILL, HOST_PULL, HOST_SNOOP};

var
  way: array [Way] of WayEntry;
  tracker: array [Entry] of Tracker;
  victim: Victim;
  snoop: Snoop;
  tag_read: Stage;
  resolve: Stage;
  reserved: 0..REQUEST_ENTRIES;
  ahead_line: Line;
  ahead_entry: Entry;
  ahead_victim_line: Line;
  ahead_victim_entry: Entry;
  registered_join: Entry;
  resolved_join: Entry;
  created: array [Entry] of boolean;
  created_now: array [Entry] of boolean;
  mem: array [Line] of Val;
  last: array [Line] of Val;

function Live(e: Entry): boolean;
begin
  return !isundefined(tracker[e].state);
end;

function Flip(v: Val): Val;
begin
  return 1 - v;
end;

-- Each operation carries the number of older operations to its line that
-- are still in flight, so the order check needs no absolute counters.
procedure AgeLine(l: Line);
begin
  if !isundefined(tag_read.source) & !isundefined(tag_read.op.line) & tag_read.op.line = l
     & tag_read.source != SRC_SNOOP & tag_read.source != SRC_FILL & tag_read.op.seq > 0 then
    tag_read.op.seq := tag_read.op.seq - 1;
  endif;
  if !isundefined(resolve.source) & !isundefined(resolve.op.line) & resolve.op.line = l
     & resolve.source != SRC_SNOOP & resolve.source != SRC_FILL & resolve.op.seq > 0 then
    resolve.op.seq := resolve.op.seq - 1;
  endif;
  for e: Entry do
    if Live(e) then
      if !isundefined(tracker[e].op.line) & tracker[e].op.line = l & tracker[e].op.seq > 0 then
        tracker[e].op.seq := tracker[e].op.seq - 1;
      endif;
      for i: 0..LIST_DEPTH - 1 do
        if i < tracker[e].count & tracker[e].list[i].line = l & tracker[e].list[i].seq > 0 then
          tracker[e].list[i].seq := tracker[e].list[i].seq - 1;
        endif;
      endfor;
    endif;
  endfor;
end;

function OlderOps(l: Line): 0..8;
var n: 0..8;
begin
  n := 0;
  if !isundefined(tag_read.source) & tag_read.source = SRC_NEW & tag_read.op.line = l then n := n + 1; endif;
  if !isundefined(resolve.source) & resolve.source = SRC_NEW & resolve.op.line = l then n := n + 1; endif;
  for e: Entry do
    if Live(e) then
      if !isundefined(tracker[e].op.line) & tracker[e].op.line = l then n := n + 1; endif;
      for i: 0..LIST_DEPTH - 1 do
        if i < tracker[e].count & tracker[e].list[i].line = l then n := n + 1; endif;
      endfor;
    endif;
  endfor;
  return n;
end;

-- Request entries are the low indices, the eviction entry the top one.
function RequestEntry(e: Entry): boolean;
begin
  return e < REQUEST_ENTRIES;
end;

function FreeRequestEntries(): 0..REQUEST_ENTRIES;
var n: 0..REQUEST_ENTRIES;
begin
  n := 0;
  for e: Entry do
    if RequestEntry(e) & !Live(e) then n := n + 1; endif;
  endfor;
  return n;
end;

function OpsInFlight(): 0..8;
var n: 0..8;
begin
  n := 0;
  for e: Entry do
    if Live(e) then
      n := n + tracker[e].count;
      switch tracker[e].state
      case ENTRY_WAIT, ENTRY_PENDING, ENTRY_FILL: n := n + 1;
      else
      endswitch;
    endif;
  endfor;
  if !isundefined(tag_read.source) & tag_read.source = SRC_NEW then n := n + 1; endif;
  if !isundefined(resolve.source) & resolve.source = SRC_NEW then n := n + 1; endif;
  return n;
end;

procedure Perform(o: Op; w: Way);
begin
  assert o.seq = 0 "operations to one line performed out of order";
  AgeLine(o.line);
  if o.kind = OP_READ then
    assert way[w].data = last[o.line] "read returns the last write";
  else
    way[w].data := Flip(way[w].data);
    last[o.line] := way[w].data;
    way[w].state := WAY_M;
  endif;
end;

procedure Free(e: Entry);
begin
  -- a waiting entry whose retry hit never held a way
  if RequestEntry(e) & tracker[e].state != ENTRY_WAIT & !isundefined(tracker[e].way) then
    way[tracker[e].way].locked := false;
  endif;
  undefine tracker[e];
end;

procedure Append(e: Entry; o: Op);
begin
  assert Live(e) & tracker[e].line = o.line "joined a freed entry";
  assert tracker[e].count < LIST_DEPTH "wait list overflow";
  tracker[e].list[tracker[e].count] := o;
  tracker[e].count := tracker[e].count + 1;
end;

-- Operations on the list that the tracker already holds; a join stays
-- fresh until it is applied, in the cycle after its resolve
function Held(e: Entry): 0..LIST_DEPTH;
begin
  if tracker[e].fresh then return tracker[e].count - 1; endif;
  return tracker[e].count;
end;

procedure PopHead(e: Entry);
begin
  for i: 0..LIST_DEPTH - 2 do
    tracker[e].list[i] := tracker[e].list[i + 1];
  endfor;
  undefine tracker[e].list[LIST_DEPTH - 1];
  tracker[e].count := tracker[e].count - 1;
  tracker[e].issued := false;
end;

procedure CheckSingleTransaction(e: Entry; l: Line);
begin
  for x: Entry do
    if x != e & Live(x) & tracker[x].line = l
       & tracker[x].state != ENTRY_WAIT & tracker[x].state != ENTRY_REPLAY then
      assert tracker[x].state != ENTRY_EVICT "lookup of a line being evicted sent a second request";
      error "second host transaction for one line";
    endif;
  endfor;
end;

-- Resolve a lookup: join a live entry, hit, or miss and allocate
procedure Lookup(s: Stage; prev_line: Line; prev_entry: Entry;
                 prev_victim_line: Line; prev_victim_entry: Entry);
var c: Entry; found: boolean; hit: boolean; w: Way; candidate: boolean;
    e: Entry; dirty: boolean; evict_entry: Entry; l: Line; replaying: boolean;
begin
  l := s.op.line;
  undefine c;
  found := false;

  -- CAM result, re-checked and bypassed
  if !isundefined(s.cam) then
    c := s.cam;
    found := true;
    if LIVE_RECHECK & (!Live(c) | tracker[c].line != l) then
      found := false;
    endif;
  endif;
  replaying := false;
  if found then
    if Live(c) then replaying := tracker[c].state = ENTRY_REPLAY; endif;
  endif;
  if !isundefined(prev_line) & prev_line = l & !isundefined(prev_entry) & !replaying then
    c := prev_entry;
    found := Live(c) | !LIVE_RECHECK;
  endif;
  if VICTIM_BYPASS & !isundefined(prev_victim_line) & prev_victim_line = l then
    cover "victim line bypassed to the next lookup" true;
    c := prev_victim_entry;
    found := true;
  endif;
  if found & (s.source = SRC_REPLAY | s.source = SRC_RETRY) & c = s.entry then
    found := false;
  endif;

  -- wait on the line's entry
  if found then
    cover "lookup joined a wait list" true;
    assert s.source != SRC_RETRY | tracker[s.entry].count = 0 "waiting entry joined another";
    Append(c, s.op);
    tracker[c].fresh := true;
    resolved_join := c;
    if s.source = SRC_RETRY then undefine tracker[s.entry]; else reserved := reserved - 1; endif;
    ahead_line := l;
    ahead_entry := c;
    return;
  endif;

  -- tag compare
  hit := false;
  for i: Way do
    if way[i].state != WAY_I & way[i].state != WAY_FP & way[i].line = l then
      hit := true;
      w := i;
    endif;
  endfor;
  if hit then
    assert s.source != SRC_RETRY | tracker[s.entry].count = 0 "waiting entry hit with waiters";
    Perform(s.op, w);
    if s.source = SRC_RETRY then
      tracker[s.entry].state := ENTRY_REPLAY;
      tracker[s.entry].issued := false;
    else
      reserved := reserved - 1;
    endif;
    ahead_line := l;
    undefine ahead_entry;
    return;
  endif;

  -- choose a victim way
  candidate := false;
  for i: Way do
    if way[i].state = WAY_I then
      if !candidate then w := i; endif;
      candidate := true;
    endif;
  endfor;
  if !candidate then
    for i: Way do
      if (way[i].state = WAY_E | way[i].state = WAY_M) & !way[i].locked then
        if !candidate then w := i; endif;
        candidate := true;
      endif;
    endfor;
  endif;
  dirty := candidate & way[w].state = WAY_M;
  if dirty & (Live(ENTRIES - 1) | !isundefined(victim.line)) then
    candidate := false;
  endif;

  -- take the entry
  if s.source = SRC_RETRY then
    e := s.entry;
  else
    for x: Entry do
      if RequestEntry(x) & !Live(x) then e := x; endif;
    endfor;
    reserved := reserved - 1;
    tracker[e].line := l;
    tracker[e].op := s.op;
    tracker[e].count := 0;
    tracker[e].issued := false;
    tracker[e].fresh := false;
    created_now[e] := true;
  endif;
  ahead_line := l;
  ahead_entry := e;

  -- wait for a way or a victim buffer entry
  if !candidate then
    cover "miss waits for a resource" true;
    tracker[e].state := ENTRY_WAIT;
    tracker[e].issued := false;
    return;
  endif;

  -- hand a dirty victim to the eviction engine
  if dirty then
    evict_entry := ENTRIES - 1;
    tracker[evict_entry].state := ENTRY_EVICT;
    tracker[evict_entry].line := way[w].line;
    tracker[evict_entry].count := 0;
    tracker[evict_entry].issued := false;
    tracker[evict_entry].fresh := false;
    created_now[evict_entry] := true;
    victim.line := way[w].line;
    victim.data := way[w].data;
    victim.stale := false;
    ahead_victim_line := way[w].line;
    ahead_victim_entry := evict_entry;
  endif;

  -- send the request
  CheckSingleTransaction(e, l);
  way[w].state := WAY_FP;
  way[w].line := l;
  undefine way[w].data;
  way[w].locked := false;
  tracker[e].state := ENTRY_PENDING;
  tracker[e].way := w;
  tracker[e].issued := false;
end;

procedure Fill(e: Entry);
var w: Way;
begin
  w := tracker[e].way;
  way[w].data := tracker[e].fill;
  way[w].state := WAY_E;
  Perform(tracker[e].op, w);
  undefine tracker[e].op;
  undefine tracker[e].fill;
  if tracker[e].count > 0 then
    cover "fill wakes a wait list" true;
  endif;
  tracker[e].state := ENTRY_REPLAY;
  tracker[e].issued := false;
  way[w].locked := true;
  ahead_line := way[w].line;
  ahead_entry := e;
end;

procedure SnoopInvalidate(l: Line);
begin
  for i: Way do
    if (way[i].state = WAY_E | way[i].state = WAY_M) & way[i].line = l then
      assert !way[i].locked "snoop took a locked way";
      if way[i].state = WAY_M then mem[l] := way[i].data; endif;
      undefine way[i];
      way[i].state := WAY_I;
      way[i].locked := false;
    endif;
  endfor;
  if !isundefined(victim.line) & victim.line = l then
    cover "snoop hits the victim buffer" true;
    if !victim.stale then mem[l] := victim.data; endif;
    victim.stale := true;
  endif;

  -- the peer that caused the snoop writes the line
  last[l] := Flip(last[l]);
  mem[l] := last[l];
  ahead_line := l;
  undefine ahead_entry;
end;

procedure ResolveStage();
var e: Entry; prev_line: Line; prev_entry: Entry; prev_victim_line: Line; prev_victim_entry: Entry;
begin
  -- take the bypass left by the operation ahead
  undefine prev_line;
  undefine prev_entry;
  undefine prev_victim_line;
  undefine prev_victim_entry;
  if !isundefined(ahead_line) then prev_line := ahead_line; endif;
  if !isundefined(ahead_entry) then prev_entry := ahead_entry; endif;
  if !isundefined(ahead_victim_line) then prev_victim_line := ahead_victim_line; endif;
  if !isundefined(ahead_victim_entry) then prev_victim_entry := ahead_victim_entry; endif;
  undefine ahead_line;
  undefine ahead_entry;
  undefine ahead_victim_line;
  undefine ahead_victim_entry;
  if isundefined(resolve.source) then return; endif;
  switch resolve.source
  case SRC_SNOOP:
    SnoopInvalidate(resolve.op.line);
    undefine snoop;
  case SRC_FILL:
    Fill(resolve.entry);
  case SRC_REPLAY:
    e := resolve.entry;
    PopHead(e);
    if tracker[e].count = 0 & tracker[e].state = ENTRY_REPLAY then
      cover "last replay frees its entry" true;
    endif;
    Lookup(resolve, prev_line, prev_entry, prev_victim_line, prev_victim_entry);
  else
    Lookup(resolve, prev_line, prev_entry, prev_victim_line, prev_victim_entry);
  endswitch;
end;

-- CAM compare on the tag-read stage, against the entries before this cycle.
-- A replay skips its own entry, and an entry still replaying its list wins
-- over a newer entry for the line, so later operations queue behind the list.
procedure CamCompare();
begin
  if isundefined(tag_read.source) | tag_read.source = SRC_FILL | tag_read.source = SRC_SNOOP then
    return;
  endif;
  undefine tag_read.cam;
  for e: Entry do
    if Live(e) & tracker[e].line = tag_read.op.line & (CAM_FOLD | !created[e])
       & !((tag_read.source = SRC_REPLAY | tag_read.source = SRC_RETRY) & e = tag_read.entry) then
      if isundefined(tag_read.cam) | tracker[e].state = ENTRY_REPLAY then
        tag_read.cam := e;
      endif;
    endif;
  endfor;
end;

-- Bank arbitration: snoop, fill, replay, new operation
function ArbitrateInternal(): boolean;
var picked: boolean;
begin
  undefine tag_read;
  picked := false;
  if !isundefined(snoop.line) & !snoop.issued then
    tag_read.source := SRC_SNOOP;
    tag_read.op.line := snoop.line;
    tag_read.op.kind := OP_READ;
    tag_read.op.seq := 0;
    snoop.issued := true;
    return true;
  endif;
  for e: Entry do
    if !picked & Live(e) & tracker[e].state = ENTRY_FILL & !tracker[e].issued then
      tag_read.source := SRC_FILL;
      tag_read.entry := e;
      tracker[e].issued := true;
      picked := true;
    endif;
  endfor;
  if picked then return true; endif;
  for e: Entry do
    if !picked & Live(e) & !tracker[e].issued & reserved < FreeRequestEntries()
       & Held(e) > 0 & tracker[e].state = ENTRY_REPLAY then
      tag_read.source := SRC_REPLAY;
      tag_read.entry := e;
      tag_read.op := tracker[e].list[0];
      tracker[e].issued := true;
      reserved := reserved + 1;
      picked := true;
    endif;
  endfor;
  if picked then return true; endif;
  for e: Entry do
    if !picked & Live(e) & tracker[e].state = ENTRY_WAIT & !tracker[e].issued then
      tag_read.source := SRC_RETRY;
      tag_read.entry := e;
      tag_read.op := tracker[e].op;
      tracker[e].issued := true;
      picked := true;
    endif;
  endfor;
  return picked;
end;

procedure NewOp(kind: 1..2; l: Line);
begin
  if reserved < FreeRequestEntries() & OpsInFlight() < OPS_MAX then
    tag_read.op.seq := OlderOps(l);
    tag_read.source := SRC_NEW;
    if kind = 1 then tag_read.op.kind := OP_READ; else tag_read.op.kind := OP_WRITE; endif;
    tag_read.op.line := l;
    reserved := reserved + 1;
  endif;
end;

function SnoopOk(l: Line): boolean;
begin
  if !isundefined(snoop.line) then return false; endif;
  for x: Entry do
    if Live(x) & tracker[x].line = l & tracker[x].state != ENTRY_WAIT
       & tracker[x].state != ENTRY_EVICT then
      return false;
    endif;
  endfor;
  return true;
end;

function HostEventOk(h: HostEvent; e: Entry): boolean;
begin
  switch h
  case HOST_NONE: return true;
  case HOST_FILL:
    -- no grant while a snoop to the line is unanswered
    return Live(e) & tracker[e].state = ENTRY_PENDING
         & (isundefined(snoop.line) | snoop.line != tracker[e].line);
  case HOST_PULL:
    return Live(e) & tracker[e].state = ENTRY_EVICT & !isundefined(victim.line);
  else
    return false;
  endswitch;
end;

procedure HostAction(h: HostEvent; e: Entry);
begin
  switch h
  case HOST_FILL:
    assert mem[tracker[e].line] = last[tracker[e].line] "fill data is current";
    tracker[e].fill := mem[tracker[e].line];
    tracker[e].state := ENTRY_FILL;
    tracker[e].issued := false;
  case HOST_PULL:
    if !victim.stale then mem[victim.line] := victim.data; endif;
    undefine victim;
    if tracker[e].count > 0 then
      cover "eviction wakes a wait list" true;
    endif;
    tracker[e].state := ENTRY_REPLAY;
    tracker[e].issued := false;
  else
  endswitch;
end;

startstate "reset"
begin
  for i: Way do
    undefine way[i];
    way[i].state := WAY_I;
    way[i].locked := false;
  endfor;
  undefine tracker;
  undefine victim;
  undefine snoop;
  undefine tag_read;
  undefine resolve;
  reserved := 0;
  undefine ahead_line;
  undefine ahead_entry;
  undefine ahead_victim_line;
  undefine ahead_victim_entry;
  undefine registered_join;
  undefine resolved_join;
  for x: Entry do
    created[x] := false;
    created_now[x] := false;
  endfor;
  for l: Line do
    mem[l] := 0;
    last[l] := 0;
  endfor;
endstartstate;

-- Free the entries with nothing left to do, except one that this cycle's
-- resolve joined: its join is applied only in the next cycle.
procedure Retire();
begin
  for x: Entry do
    if Live(x) & tracker[x].state = ENTRY_REPLAY & Held(x) = 0 & !tracker[x].issued then
      if FREE_HOLD & !isundefined(registered_join) & registered_join = x then
        cover "a join holds an entry that would free" true;
      else
        Free(x);
      endif;
    endif;
  endfor;
end;

procedure Advance(h: HostEvent; e: Entry);
begin
  -- tag read and CAM compare run beside the resolve of the operation ahead
  CamCompare();
  ResolveStage();

  -- host side
  HostAction(h, e);

  -- the tracker applies the previous resolve's join; this one's waits a cycle
  if !isundefined(registered_join) then
    if !Live(registered_join) then error "joined a freed entry"; endif;
    tracker[registered_join].fresh := false;
  endif;
  undefine registered_join;
  if !isundefined(resolved_join) then registered_join := resolved_join; endif;
  undefine resolved_join;
  -- only a model without the CAM fold needs to know which entries are new
  for x: Entry do
    created[x] := created_now[x] & !CAM_FOLD;
    created_now[x] := false;
  endfor;
  Retire();

  -- advance the pipeline
  resolve := tag_read;
  undefine tag_read;
end;

ruleset h: HostEvent; e: Entry do
  rule "cycle"
    h != HOST_SNOOP & HostEventOk(h, e) & (h = HOST_FILL | h = HOST_PULL | e = 0)
  ==>
  var picked: boolean;
  begin
    Advance(h, e);
    picked := ArbitrateInternal();
  endrule;
endruleset;

ruleset kind: 1..2; l: Line; h: HostEvent; e: Entry do
  rule "cycle with a new operation"
    h != HOST_SNOOP & HostEventOk(h, e) & (h = HOST_FILL | h = HOST_PULL | e = 0)
  ==>
  begin
    Advance(h, e);
    if !ArbitrateInternal() then NewOp(kind, l); endif;
  endrule;
endruleset;

ruleset l: Line do
  rule "cycle with a snoop"
    SnoopOk(l)
  ==>
  var picked: boolean;
  begin
    Advance(HOST_NONE, 0);
    snoop.line := l;
    snoop.issued := false;
    picked := ArbitrateInternal();
  endrule;
endruleset;

invariant "a line sits in one way"
  forall i: Way do
    forall j: Way do
      i = j | way[i].state = WAY_I | way[j].state = WAY_I | way[i].line != way[j].line
    endforall
  endforall;

invariant "reservations fit the pool"
  reserved <= FreeRequestEntries();

liveness "every operation completes"
  OpsInFlight() = 0 & isundefined(snoop.line) & isundefined(victim.line)
  & isundefined(registered_join);
