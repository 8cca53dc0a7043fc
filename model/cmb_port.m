-- Port return slots, return banks and same-ID order of one AXI port

const
  SLOTS: 3;
  IDS: 2;
  SUBS: 2;

  -- Without the output buffer, R shows one line at a time and reads it from
  -- its register-file bank on every beat. With it, the R side reads whole
  -- lines from single-port banks into PLACES output places, and a returning
  -- head can go straight into a free place.
  OUTPUT_BUFFER: false;
  PLACES: 1;

  -- A slot picked for R is left out of the youngest match.
  -- Setting this false gives the chain race counterexample.
  PICKED_EXCLUDED: true;

  -- A line taking the direct path is left out of it as well.
  -- Setting this false gives the direct path chain race counterexample.
  DIRECT_EXCLUDED: true;

  -- Only as many returning heads as there are free places take the direct
  -- path, lowest subchannel first. Setting this false lets every returning
  -- head that finds the buffer empty take it, which gives the lost line
  -- counterexample once three heads can return together.
  DIRECT_LIMITED: true;

  -- bank value left by an earlier line of the slot
  STALE: SLOTS;

type
  Slot: 0..SLOTS-1;
  SlotOrNone: 0..SLOTS;
  Id: scalarset(IDS);
  Sub: 0..SUBS-1;
  SubOrNone: 0..SUBS;
  Depth: 0..SLOTS;
  Place: 0..PLACES-1;
  Count: 0..SUBS+PLACES;

  -- a line's data is named by the slot it reserved
  Data: 0..STALE;

  -- slots whose lines return this cycle, one bit per slot
  ReturnSet: 0..(1 << SLOTS) - 1;

  SlotState: enum { Free, Waiting, Ready, Out };

  SlotEntry: record
    state: SlotState;
    id: Id;
    head: boolean;
    youngest: boolean;
    next: Slot;
    decerr: boolean;
    sub: Sub;
  end;

  PlaceEntry: record
    valid: boolean;
    slot: Slot;
    data: Data;
  end;

  -- AR line of one cycle: a read to a subchannel or a DECERR line
  ArKind: enum { ArRead, ArDecerr };

var
  slots: array[Slot] of SlotEntry;

  -- subchannel b holds the request of slot s and returns it in any order
  inflight: array[Sub] of array[Slot] of boolean;

  -- return bank of each subchannel, entry s for slot s
  bank: array[Sub] of array[Slot] of Data;

  -- lines on R in leaving order, place 0 shows its beats
  places: array[Place] of PlaceEntry;

  -- successors named by last cycle's picks, head from the end of this cycle
  handoff: array[Slot] of boolean;

  -- reference: addresses of accepted lines per ID in AR order
  expected: array[Id] of array[Slot] of Slot;
  expected_count: array[Id] of Depth;

-- helpers

function InSet(returns: ReturnSet; s: Slot): boolean;
begin
  return ((returns >> s) & 1) = 1;
end;

procedure ClearSlot(s: Slot);
begin
  slots[s].state := Free;
  undefine slots[s].id;
  undefine slots[s].head;
  undefine slots[s].youngest;
  undefine slots[s].next;
  undefine slots[s].decerr;
  undefine slots[s].sub;
  for b: Sub do
    bank[b][s] := STALE;
  end;
end;

procedure ClearPlace(p: Place);
begin
  places[p].valid := false;
  undefine places[p].slot;
  undefine places[p].data;
end;

function FirstFree(): SlotOrNone;
begin
  for s: Slot do
    if slots[s].state = Free then
      return s;
    end;
  end;
  return SLOTS;
end;

-- subchannel holding the request of slot s
function RequestSub(s: Slot): SubOrNone;
begin
  for b: Sub do
    if inflight[b][s] then
      return b;
    end;
  end;
  return SUBS;
end;

-- slot whose line subchannel b returns this cycle
function Returning(returns: ReturnSet; b: Sub): SlotOrNone;
begin
  for s: Slot do
    if InSet(returns, s) & inflight[b][s] then
      return s;
    end;
  end;
  return SLOTS;
end;

function Used(): Count;
var
  n: Count;
begin
  n := 0;
  for p: Place do
    if places[p].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- free places this cycle, counting the place whose line sends its last beat
function Room(r_last: boolean): Count;
begin
  if r_last then
    return PLACES - Used() + 1;
  end;
  return PLACES - Used();
end;

-- returning line of subchannel b that heads its chain
function HeadReturns(returns: ReturnSet; b: Sub): boolean;
var
  s: SlotOrNone;
begin
  s := Returning(returns, b);
  if s = SLOTS then
    return false;
  end;
  return slots[s].head;
end;

function HeadsBelow(returns: ReturnSet; b: SubOrNone): Count;
var
  n: Count;
begin
  n := 0;
  for c: Sub do
    if c < b & HeadReturns(returns, c) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- the returning line of subchannel b goes straight into the output buffer
function TakesDirect(returns: ReturnSet; r_last: boolean; b: Sub): boolean;
begin
  if !OUTPUT_BUFFER | !HeadReturns(returns, b) then
    return false;
  end;
  if DIRECT_LIMITED then
    return HeadsBelow(returns, b) < Room(r_last);
  end;
  return Used() = 0;
end;

function DirectCount(returns: ReturnSet; r_last: boolean): Count;
var
  n: Count;
begin
  n := 0;
  for b: Sub do
    if TakesDirect(returns, r_last, b) then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure PushExpected(i: Id; a: Slot);
begin
  assert expected_count[i] < SLOTS "reference overflow";
  expected[i][expected_count[i]] := a;
  expected_count[i] := expected_count[i] + 1;
end;

procedure PopExpected(i: Id);
begin
  assert expected_count[i] > 0 "reference underflow";
  for k := 0 to SLOTS - 2 do
    if k + 1 < expected_count[i] then
      expected[i][k] := expected[i][k + 1];
    end;
  end;
  expected_count[i] := expected_count[i] - 1;
  undefine expected[i][expected_count[i]];
end;

-- one clock cycle
--   ar_valid, ar_kind, ar_id, ar_sub: the AR line presented this cycle
--   returns: slots whose lines come back this cycle, at most one per
--            subchannel
--   r_pick: ready head read from its bank into R (SLOTS for none)
--   r_last: the line in place 0 sends its last beat with RREADY high

procedure Cycle(ar_valid: boolean; ar_kind: ArKind; ar_id: Id; ar_sub: Sub;
                returns: ReturnSet; r_pick: SlotOrNone; r_last: boolean);
var
  returned: array[Sub] of SlotOrNone;
  direct: array[Sub] of boolean;
  leave_slot: Slot;
  leave_data: Data;
  leave_id: Id;
  entering: array[Count] of Slot;
  entering_data: array[Count] of Data;
  entering_count: Count;
  picked: array[Slot] of boolean;
  was_youngest: array[Slot] of boolean;
  successor: array[Slot] of Slot;
  new_slot: SlotOrNone;
  match: SlotOrNone;
  used: Count;
  s: Slot;
begin
  for b: Sub do
    returned[b] := Returning(returns, b);
    direct[b] := TakesDirect(returns, r_last, b);
  end;

  -- last beat, checked for data and order against the reference
  if r_last then
    leave_slot := places[0].slot;
    leave_data := places[0].data;
    leave_id := slots[leave_slot].id;
    if leave_data = STALE then
      error "R line sends stale bank data";
    end;
    if expected_count[leave_id] = 0 then
      error "R line for an ID with nothing outstanding";
    end;
    assert leave_data = expected[leave_id][0] "R line out of AR order or wrong data";
    PopExpected(leave_id);
  end;

  -- lines entering R: direct path in subchannel order, then one bank read
  for t: Slot do
    picked[t] := false;
  end;
  entering_count := 0;
  for b: Sub do
    if direct[b] then
      s := returned[b];
      picked[s] := true;
      entering[entering_count] := s;
      entering_data[entering_count] := s;
      entering_count := entering_count + 1;
    end;
  end;
  if r_pick != SLOTS then
    s := r_pick;
    if slots[s].state != Ready | !slots[s].head then
      error "pick of a slot that is not a ready head";
    end;
    picked[s] := true;
    entering[entering_count] := s;
    if slots[s].decerr then
      entering_data[entering_count] := s;
    else
      entering_data[entering_count] := bank[slots[s].sub][s];
    end;
    entering_count := entering_count + 1;
  end;
  for t: Slot do
    if picked[t] then
      was_youngest[t] := slots[t].youngest;
      if !slots[t].youngest then
        successor[t] := slots[t].next;
      end;
    end;
  end;

  -- AR acceptance reserves a slot and links behind the youngest match
  new_slot := SLOTS;
  if ar_valid then
    new_slot := FirstFree();
    assert new_slot != SLOTS "AR accepted without a free slot";
    match := SLOTS;
    for t: Slot do
      if slots[t].state != Free & slots[t].id = ar_id & slots[t].youngest then
        if !(PICKED_EXCLUDED & picked[t] & (DIRECT_EXCLUDED | r_pick = t)) then
          if match != SLOTS then
            error "two youngest slots for one ID";
          end;
          match := t;
        end;
      end;
    end;
  end;

  -- every returned line is written to its bank entry
  for b: Sub do
    if returned[b] != SLOTS then
      s := returned[b];
      if slots[s].state != Waiting then
        error "line returned to a slot that is not waiting";
      end;
      slots[s].state := Ready;
      bank[b][s] := s;
      inflight[b][s] := false;
    end;
  end;

  -- new slot written
  if ar_valid then
    s := new_slot;
    slots[s].id := ar_id;
    slots[s].youngest := true;
    undefine slots[s].next;
    if match = SLOTS then
      slots[s].head := true;
    else
      slots[s].head := false;
      slots[match].youngest := false;
      slots[match].next := s;
    end;
    if ar_kind = ArDecerr then
      slots[s].state := Ready;
      slots[s].decerr := true;
      undefine slots[s].sub;
    else
      slots[s].state := Waiting;
      slots[s].decerr := false;
      slots[s].sub := ar_sub;
      inflight[ar_sub][s] := true;
    end;
    PushExpected(ar_id, s);
  end;

  -- successors named last cycle take the head
  for t: Slot do
    if handoff[t] then
      slots[t].head := true;
      handoff[t] := false;
    end;
  end;

  -- R side. A finished line frees its slot. A picked line gives up the head
  -- and the youngest flag at once and names its successor, if any, for the
  -- next cycle.
  if r_last then
    for p: Place do
      if p < PLACES - 1 then
        places[p] := places[p + 1];
      end;
    end;
    ClearPlace(PLACES - 1);
    ClearSlot(leave_slot);
  end;
  for k: Count do
    if k < entering_count then
      s := entering[k];
      slots[s].state := Out;
      slots[s].head := false;
      slots[s].youngest := false;
      undefine slots[s].next;
      if !was_youngest[s] then
        handoff[successor[s]] := true;
      end;

      -- a line with no place left is lost, which only the unlimited direct
      -- path can cause
      used := Used();
      if used < PLACES then
        places[used].valid := true;
        places[used].slot := s;
        places[used].data := entering_data[k];
      end;
    end;
  end;
end;

function CycleAllowed(ar_valid: boolean;
                      returns: ReturnSet; r_pick: SlotOrNone; r_last: boolean): boolean;
begin
  -- AR is taken only with a free slot
  if ar_valid & FirstFree() = SLOTS then return false; end;

  if r_last & !places[0].valid then return false; end;
  if r_pick != SLOTS then
    if slots[r_pick].state != Ready then return false; end;
    if !slots[r_pick].head then return false; end;
  end;

  -- a returned line is in flight, and a subchannel returns one line a cycle
  for s: Slot do
    if InSet(returns, s) then
      if RequestSub(s) = SUBS then return false; end;
      for t: Slot do
        if t < s & InSet(returns, t) then
          if RequestSub(t) = RequestSub(s) then return false; end;
        end;
      end;
    end;
  end;

  -- a bank read needs a place left after the direct path, and a single-port
  -- bank is not read in a cycle it is written
  if r_pick != SLOTS then
    if DirectCount(returns, r_last) >= Room(r_last) then return false; end;
    if OUTPUT_BUFFER & !slots[r_pick].decerr then
      if Returning(returns, slots[r_pick].sub) != SLOTS then return false; end;
    end;
  end;
  return true;
end;

-- chain checks

function CountSlots(i: Id): Depth;
var
  n: Depth;
begin
  n := 0;
  for s: Slot do
    if slots[s].state != Free & slots[s].id = i then
      n := n + 1;
    end;
  end;
  return n;
end;

function InChain(s: Slot): boolean;
begin
  return slots[s].state = Waiting | slots[s].state = Ready;
end;

function Leads(s: Slot): boolean;
begin
  return slots[s].head | handoff[s];
end;

function CountWaiting(i: Id): Depth;
var
  n: Depth;
begin
  n := 0;
  for s: Slot do
    if InChain(s) & slots[s].id = i then
      n := n + 1;
    end;
  end;
  return n;
end;

-- lines on R have left their chains, and a successor named by a pick counts
-- as head
function ChainIntact(i: Id): boolean;
var
  heads: Depth;
  youngest: Depth;
  walked: Depth;
  at: Slot;
  done: boolean;
begin
  heads := 0;
  youngest := 0;
  for s: Slot do
    if InChain(s) & slots[s].id = i then
      if Leads(s) then
        heads := heads + 1;
        at := s;
      end;
      if slots[s].youngest then
        youngest := youngest + 1;
      end;
    end;
  end;
  if CountWaiting(i) = 0 then
    return heads = 0 & youngest = 0;
  end;
  if heads != 1 | youngest != 1 then
    return false;
  end;

  -- walk from the head, every chained slot of the ID is met once
  walked := 1;
  done := slots[at].youngest;
  while !done do
    at := slots[at].next;
    if !InChain(at) | slots[at].id != i | Leads(at) | walked = SLOTS then
      return false;
    end;
    walked := walked + 1;
    done := slots[at].youngest;
  end;
  return walked = CountWaiting(i);
end;

startstate
begin
  for s: Slot do
    ClearSlot(s);
    handoff[s] := false;
  end;
  for b: Sub do
    for s: Slot do
      inflight[b][s] := false;
    end;
  end;
  for p: Place do
    ClearPlace(p);
  end;
  for i: Id do
    expected_count[i] := 0;
    for k: Slot do
      undefine expected[i][k];
    end;
  end;
end;

-- A cycle without an AR line names no ID, so IDs stay symmetric.

ruleset returns: ReturnSet; r_pick: SlotOrNone; r_last: boolean do
  rule "cycle"
    CycleAllowed(false, returns, r_pick, r_last)
  ==>
  var
    no_id: Id;
  begin
    undefine no_id;
    Cycle(false, ArRead, no_id, 0, returns, r_pick, r_last);
  end;
end;

ruleset ar_kind: ArKind; ar_id: Id; ar_sub: Sub;
        returns: ReturnSet; r_pick: SlotOrNone; r_last: boolean do
  rule "cycle with AR"
    (ar_kind = ArRead | ar_sub = 0)
    & CycleAllowed(true, returns, r_pick, r_last)
  ==>
  begin
    Cycle(true, ar_kind, ar_id, ar_sub, returns, r_pick, r_last);
  end;
end;

-- ownership

invariant "one R place without the output buffer"
  OUTPUT_BUFFER | PLACES = 1;

invariant "every waiting slot has exactly one request in flight, on its subchannel"
  forall s: Slot do
    (RequestSub(s) != SUBS) = (slots[s].state = Waiting)
    &
    (slots[s].state = Waiting -> inflight[slots[s].sub][s])
    &
    forall b: Sub do forall c: Sub do
      (inflight[b][s] & inflight[c][s]) -> b = c
    end end
  end;

invariant "bank entries hold only the current line of their slot"
  forall b: Sub do forall s: Slot do
    bank[b][s] != STALE ->
      ((slots[s].state = Ready | slots[s].state = Out)
       & !slots[s].decerr & slots[s].sub = b & bank[b][s] = s)
  end end;

invariant "a returned line is in its bank"
  forall s: Slot do
    (slots[s].state = Ready & !slots[s].decerr) -> bank[slots[s].sub][s] = s
  end;

invariant "every line on R has exactly one place"
  forall s: Slot do
    (slots[s].state = Out) =
      (exists p: Place do places[p].valid & places[p].slot = s end)
  end
  &
  forall p: Place do forall q: Place do
    (places[p].valid & places[q].valid & places[p].slot = places[q].slot) -> p = q
  end end;

invariant "places fill from place 0"
  forall p: Place do
    p = 0 | !places[p].valid | places[p - 1].valid
  end;

invariant "slot count matches the reference"
  forall i: Id do
    expected_count[i] = CountSlots(i)
  end;

invariant "each busy ID chain runs from one head to one youngest"
  forall i: Id do
    ChainIntact(i)
  end;

invariant "links stay inside one busy ID chain"
  forall s: Slot do
    (InChain(s) & !slots[s].youngest) ->
      (InChain(slots[s].next)
       & slots[slots[s].next].id = slots[s].id
       & !Leads(slots[s].next)
       & slots[s].next != s
       & forall t: Slot do
           (t != s & InChain(t) & !slots[t].youngest) ->
             slots[t].next != slots[s].next
         end)
  end;

invariant "lines on R have left their chains"
  forall s: Slot do
    slots[s].state = Out -> (!slots[s].head & !slots[s].youngest & !handoff[s])
  end;

invariant "a named successor waits and is not yet head"
  forall s: Slot do
    handoff[s] -> (InChain(s) & !slots[s].head)
  end;

-- deadlock

liveness "every accepted read leaves"
  forall s: Slot do slots[s].state = Free end;
