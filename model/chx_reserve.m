-- Chamonix-DCOH eviction reserve model

const
  ENTRIES: 4;
  EVICT_RESERVE: 2;
  LINES: 3;
  LIST_DEPTH: 1;
  VICTIMS: 1;

  -- Count the times a waiter of bank 0 is passed over
  ORDER_CHECK: false;
  WAIT_BOUND: 3;

  -- Order bank 0's resource waiters with an allocation turn
  WAITER_ORDER: false;

type
  Bank: 0..1;
  Entry: 0..ENTRIES - 1;
  Line: 0..LINES - 1;
  Kind: 0..1;
  Passes: 0..WAIT_BOUND + 1;

  EntryState: enum {ENTRY_RESERVED, ENTRY_REQUEST, ENTRY_WAIT, ENTRY_REPLAY, ENTRY_EVICT};

  TrackerEntry: record
    state: EntryState;
    bank: Bank;
    line: Line;
    count: 0..LIST_DEPTH;
    joined: boolean;
    passed: Passes;
  end;

  WayState: enum {WAY_I, WAY_DIRTY, WAY_FP};

  BankWay: record
    state: WayState;
    line: Line;
    holder: Entry;
  end;

  Source: enum {SRC_NEW, SRC_RETRY, SRC_REPLAY};

  Stage: record
    source: Source;
    entry: Entry;
    line: Line;
  end;

  -- 0 is idle, 1..LINES a new operation on line - 1, then one action an entry
  Action: 0..LINES + ENTRIES;

  -- How bank 1 resolves a miss: no victim, a dirty victim, or a locked way
  Outcome: enum {MISS_FREE_WAY, MISS_DIRTY, MISS_LOCKED};

var
  tracker: array [Entry] of TrackerEntry;
  way: BankWay;
  victims_used: array [Bank] of 0..VICTIMS;
  stage: array [Bank] of Stage;
  -- kind 0 offers entries for new operations, kind 1 for evictions
  offer: array [Kind] of array [Bank] of Entry;
  refill_turn: array [Kind] of Bank;
  -- allocation turn of bank 0 and the classes its holder lacks
  turn: Entry;
  turn_last: Entry;
  held_way: boolean;
  held_evict: boolean;
  held_victim: boolean;
  hold_line: Line;
  wake: boolean;

function Live(e: Entry): boolean;
begin
  return !isundefined(tracker[e].state);
end;

function Offered(e: Entry): boolean;
begin
  for k: Kind do
    for b: Bank do
      if !isundefined(offer[k][b]) & offer[k][b] = e then return true; endif;
    endfor;
  endfor;
  return false;
end;

function InStage(e: Entry): boolean;
begin
  for b: Bank do
    if !isundefined(stage[b].source) & stage[b].entry = e then return true; endif;
  endfor;
  return false;
end;

-- The live entry of a bank 0 line, which the CAM finds
function LineHolder(l: Line): 0..ENTRIES;
begin
  for e: Entry do
    if Live(e) & tracker[e].state != ENTRY_RESERVED & tracker[e].bank = 0 & tracker[e].line = l then
      return e;
    endif;
  endfor;
  return ENTRIES;
end;

-- Offers for new operations, reserved entries and every live entry but an
-- eviction that nothing joined
function Carrying(): 0..ENTRIES + 2;
var n: 0..ENTRIES + 2;
begin
  n := 0;
  for b: Bank do
    if !isundefined(offer[0][b]) then n := n + 1; endif;
  endfor;
  for e: Entry do
    if Live(e) then
      if tracker[e].state != ENTRY_EVICT then
        n := n + 1;
      elsif tracker[e].joined then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function OtherRequest(e: Entry): boolean;
begin
  for x: Entry do
    if x != e & Live(x) & tracker[x].bank = 1 & tracker[x].state = ENTRY_REQUEST then return true; endif;
  endfor;
  return false;
end;

procedure Release(e: Entry);
begin
  assert isundefined(turn) | turn != e "the turn holder freed while waiting";
  wake := true;
  if tracker[e].bank = 0 & !isundefined(way.holder) & way.holder = e then
    undefine way.holder;
  endif;
  undefine tracker[e];
end;

procedure Pass(x: Entry);
begin
  cover "a waiter is passed over" true;
  if tracker[x].passed < WAIT_BOUND + 1 then
    tracker[x].passed := tracker[x].passed + 1;
  endif;
end;

-- Note each waiter of bank 0 that another miss passes
procedure PassWaiters(taker: Entry);
begin
  for x: Entry do
    if ORDER_CHECK & x != taker & Live(x) & tracker[x].bank = 0 & tracker[x].state = ENTRY_WAIT then
      Pass(x);
    endif;
  endfor;
end;

function StartEviction(b: Bank): Entry;
var evict_entry: Entry;
begin
  evict_entry := offer[1][b];
  undefine offer[1][b];
  tracker[evict_entry].state := ENTRY_EVICT;
  tracker[evict_entry].bank := b;
  tracker[evict_entry].count := 0;
  tracker[evict_entry].joined := false;
  victims_used[b] := victims_used[b] + 1;
  return evict_entry;
end;

procedure Wait(e: Entry);
begin
  if tracker[e].state != ENTRY_WAIT then
    tracker[e].passed := 0;
  endif;
  tracker[e].state := ENTRY_WAIT;
end;

-- Take bank 0's way for a miss, handing a dirty victim to an eviction entry,
-- or wait
procedure Miss(e: Entry; l: Line);
var usable: boolean; victim_line: Line; refused: boolean; holder: boolean;
    lacks_way: boolean; lacks_evict: boolean; lacks_victim: boolean; dirty: boolean;
begin
  holder := !isundefined(turn) & turn = e;
  lacks_way := !isundefined(way.holder) | way.state = WAY_FP;
  dirty := way.state = WAY_DIRTY;
  lacks_evict := dirty & isundefined(offer[1][0]);
  lacks_victim := dirty & victims_used[0] >= VICTIMS;

  -- refuse a unit of a class that the turn holder lacks
  refused := false;
  if WAITER_ORDER & !isundefined(turn) & !holder then
    if held_way | (dirty & (held_evict | held_victim)) then
      cover "an allocation is refused" true;
      refused := true;
    endif;
  endif;

  usable := false;
  if !refused & !lacks_way & !lacks_evict & !lacks_victim then
    if dirty then
      cover "a miss takes the eviction offer" true;
      victim_line := way.line;
      tracker[StartEviction(0)].line := victim_line;
    endif;
    usable := true;
  endif;

  tracker[e].bank := 0;
  tracker[e].line := l;
  if usable then
    PassWaiters(e);
    tracker[e].state := ENTRY_REQUEST;
    undefine tracker[e].passed;
    way.state := WAY_FP;
    way.line := l;
    way.holder := e;
    if holder then
      -- the turn passes in the next cycle
      turn_last := e;
      undefine turn;
      held_way := false;
      held_evict := false;
      held_victim := false;
      undefine hold_line;
    endif;
  else
    if holder & !refused then
      if lacks_way then
        held_way := true;
        hold_line := way.line;
      endif;
      if lacks_evict then held_evict := true; endif;
      if lacks_victim then held_victim := true; endif;
    endif;
    Wait(e);
  endif;
end;

-- Give a free turn to the next waiter of bank 0 in entry order
procedure GiveTurn();
var start: 0..ENTRIES; x: Entry;
begin
  if !WAITER_ORDER | !isundefined(turn) then return; endif;
  if isundefined(turn_last) then start := 0; else start := turn_last + 1; endif;
  for i: 0..ENTRIES - 1 do
    x := (start + i) % ENTRIES;
    if isundefined(turn) & Live(x) then
      if tracker[x].bank = 0 & tracker[x].state = ENTRY_WAIT then
        turn := x;
        wake := true;
      endif;
    endif;
  endfor;
end;

-- Bank 1 keeps no lines: its misses find a free way, a dirty victim or a
-- locked way, and it joins nothing
procedure MissOther(e: Entry; o: Outcome);
begin
  tracker[e].bank := 1;
  undefine tracker[e].line;
  switch o
  case MISS_FREE_WAY:
    tracker[e].state := ENTRY_REQUEST;
    undefine tracker[e].passed;
  case MISS_DIRTY:
    if !isundefined(offer[1][1]) & victims_used[1] < VICTIMS then
      if StartEviction(1) = e then error "an eviction takes its own miss's entry"; endif;
      tracker[e].state := ENTRY_REQUEST;
      undefine tracker[e].passed;
    else
      if isundefined(offer[1][1]) then
        cover "bank 1 waits for an eviction entry" true;
      endif;
      Wait(e);
    endif;
  case MISS_LOCKED:
    if OtherRequest(e) then
      Wait(e);
    else
      tracker[e].state := ENTRY_REQUEST;
      undefine tracker[e].passed;
    endif;
  endswitch;
end;

procedure Resolve();
var s: Stage; c: 0..ENTRIES;
begin
  -- bank 0
  s := stage[0];
  undefine stage[0];
  if !isundefined(s.source) then
    switch s.source
    case SRC_NEW:
      c := LineHolder(s.line);
      if c < ENTRIES then
        -- join the line's entry and give back the reserved one
        assert tracker[c].count < LIST_DEPTH "wait list overflow";
        tracker[c].count := tracker[c].count + 1;
        if tracker[c].state = ENTRY_EVICT then
          cover "an operation joins an eviction" true;
          tracker[c].joined := true;
        endif;
        undefine tracker[s.entry];
      elsif way.state = WAY_DIRTY & way.line = s.line then
        undefine tracker[s.entry];
      else
        tracker[s.entry].count := 0;
        Miss(s.entry, s.line);
      endif;
    case SRC_RETRY:
      cover "a waiting entry retries" true;
      Miss(s.entry, s.line);
    case SRC_REPLAY:
      tracker[s.entry].count := tracker[s.entry].count - 1;
      if isundefined(way.holder) | way.holder != s.entry then
        -- a joined eviction replays on its own entry once its line has left
        cover "a joined eviction replays a miss" true;
        Miss(s.entry, s.line);
      endif;
    endswitch;
  endif;

end;

-- Bank 1 resolves in the cycle it takes its operation
procedure ResolveOther(o: Outcome);
var s: Stage;
begin
  s := stage[1];
  undefine stage[1];
  if !isundefined(s.source) then
    tracker[s.entry].count := 0;
    MissOther(s.entry, o);
  endif;
end;

procedure Host(h: 0..ENTRIES);
var e: Entry;
begin
  if h = 0 then return; endif;
  e := h - 1;
  wake := true;
  switch tracker[e].state
  case ENTRY_REQUEST:
    if tracker[e].bank = 0 then way.state := WAY_DIRTY; endif;
    tracker[e].state := ENTRY_REPLAY;
  case ENTRY_EVICT:
    victims_used[tracker[e].bank] := victims_used[tracker[e].bank] - 1;
    undefine tracker[e].joined;
    tracker[e].state := ENTRY_REPLAY;
  else
  endswitch;
end;

procedure Retire();
begin
  for e: Entry do
    if Live(e) then
      if tracker[e].state = ENTRY_REPLAY & tracker[e].count = 0 & !InStage(e) then
        Release(e);
      endif;
    endif;
  endfor;
end;

procedure Issue(b: Bank; a: Action);
var e: Entry; c: 0..ENTRIES;
begin
  if a = 0 then return; endif;
  if a <= LINES then
    if b = 0 then
      c := LineHolder(a - 1);
      if c < ENTRIES then
        if tracker[c].count >= LIST_DEPTH then return; endif;
      endif;
    endif;
    e := offer[0][b];
    undefine offer[0][b];
    tracker[e].state := ENTRY_RESERVED;
    tracker[e].bank := b;
    stage[b].source := SRC_NEW;
    stage[b].entry := e;
    if b = 0 then stage[b].line := a - 1; endif;
    return;
  endif;
  e := a - LINES - 1;
  if b = 0 & !isundefined(turn) then
    if e = turn then wake := false; endif;
  endif;
  if tracker[e].state = ENTRY_WAIT then
    stage[b].source := SRC_RETRY;
  else
    stage[b].source := SRC_REPLAY;
  endif;
  stage[b].entry := e;
  if b = 0 then stage[b].line := tracker[e].line; endif;
end;

-- Refill the empty offers as the tracker does: eviction offers first, each
-- kind starting at the bank whose turn it is, and offers for new operations
-- only while more than the reserve stays free or offered for evictions
procedure Refill();
var spare: array [Entry] of boolean; free_count: 0..ENTRIES + 2; used: 0..2;
    k: Kind; b: Bank; filled: array [Kind] of array [Bank] of boolean;
begin
  free_count := 0;
  for e: Entry do
    spare[e] := !Live(e) & !Offered(e);
    if spare[e] then free_count := free_count + 1; endif;
  endfor;
  for x: Bank do
    if !isundefined(offer[1][x]) then free_count := free_count + 1; endif;
  endfor;
  used := 0;
  for x: Kind do
    for y: Bank do
      filled[x][y] := false;
    endfor;
  endfor;
  for step: 0..3 do
    if step < 2 then
      k := 1;
      b := (step + refill_turn[1]) % 2;
    else
      k := 0;
      b := (step + refill_turn[0]) % 2;
    endif;
    if isundefined(offer[k][b]) & (k = 1 | free_count > EVICT_RESERVE + used) then
      for e: Entry do
        if isundefined(offer[k][b]) & spare[e] then
          offer[k][b] := e;
          spare[e] := false;
          filled[k][b] := true;
          if k = 0 then used := used + 1; endif;
        endif;
      endfor;
    endif;
  endfor;

  -- hand each turn on while the other bank's offer of that kind stays empty
  for x: Kind do
    if filled[x][refill_turn[x]] & isundefined(offer[x][1 - refill_turn[x]]) then
      refill_turn[x] := 1 - refill_turn[x];
    endif;
  endfor;
end;

-- A wake retries the turn holder before bank 0 takes other work
function HolderWoken(): boolean;
begin
  if !wake | isundefined(turn) then return false; endif;
  return !InStage(turn);
end;

function CanIssue(b: Bank; a: Action): boolean;
var e: Entry;
begin
  if a = 0 then return true; endif;
  if WAITER_ORDER & b = 0 & HolderWoken() then
    if a = 0 then return true; endif;
    if a <= LINES then return false; endif;
    return a - LINES - 1 = turn;
  endif;
  if a <= LINES then
    if b = 0 & WAITER_ORDER & held_way then
      if hold_line = a - 1 then return false; endif;
    endif;
    return !isundefined(offer[0][b]) & (b = 0 | a = 1);
  endif;
  e := a - LINES - 1;
  if !Live(e) then return false; endif;
  if tracker[e].bank != b | InStage(e) then return false; endif;
  if WAITER_ORDER & b = 0 & tracker[e].state = ENTRY_WAIT then
    if isundefined(turn) then return false; endif;
    if turn != e then return false; endif;
  endif;
  return tracker[e].state = ENTRY_WAIT | (tracker[e].state = ENTRY_REPLAY & tracker[e].count > 0);
end;

function CanAnswer(h: 0..ENTRIES): boolean;
begin
  if h = 0 then return true; endif;
  if !Live(h - 1) then return false; endif;
  return tracker[h - 1].state = ENTRY_REQUEST | tracker[h - 1].state = ENTRY_EVICT;
end;

startstate "reset"
begin
  undefine tracker;
  way.state := WAY_I;
  undefine way.line;
  undefine way.holder;
  for b: Bank do
    victims_used[b] := 0;
  endfor;
  undefine stage;
  undefine offer;
  for k: Kind do
    refill_turn[k] := 0;
  endfor;
  undefine turn;
  undefine turn_last;
  held_way := false;
  held_evict := false;
  held_victim := false;
  undefine hold_line;
  wake := false;
  Refill();
endstartstate;

-- One clock cycle: both banks resolve the operations they took in the last
-- cycle, the host answers at most one entry, idle entries free, each bank
-- takes a new operation, a retry or a replay, and the offers are refilled.
ruleset a0: Action; a1: Action; h: 0..ENTRIES; o: Outcome do
  rule "cycle"
    CanIssue(0, a0) & CanIssue(1, a1) & CanAnswer(h)
    & (o = MISS_FREE_WAY | a1 != 0)
  ==>
  begin
    Resolve();
    Host(h);
    Retire();
    Issue(0, a0);
    Issue(1, a1);
    ResolveOther(o);
    Refill();
    GiveTurn();
    if !WAITER_ORDER | isundefined(turn) then wake := false; endif;
  endrule;
endruleset;

invariant "operations within the limit"
  Carrying() <= ENTRIES - EVICT_RESERVE;

invariant "offers name free entries"
  forall k: Kind do
    forall b: Bank do
      isundefined(offer[k][b]) | !Live(offer[k][b])
    endforall
  endforall;

invariant "a waiter is passed over at most its bound"
  forall e: Entry do
    !Live(e) | tracker[e].state != ENTRY_WAIT | tracker[e].passed <= WAIT_BOUND
  endforall;

liveness "every entry frees"
  forall e: Entry do !Live(e) endforall;
