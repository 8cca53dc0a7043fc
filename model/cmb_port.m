-- Port return slots and same-ID order (one AXI port, two subchannels)

const
  SLOTS: 3;
  IDS: 2;
  SUBS: 2;

  -- A slot picked for R is left out of the youngest match.
  -- Setting this false gives the chain race counterexample.
  PICKED_EXCLUDED: true;

type
  Slot: 0..SLOTS-1;
  SlotOrNone: 0..SLOTS;
  Id: 0..IDS-1;
  Sub: 0..SUBS-1;
  Depth: 0..SLOTS;

  SlotState: enum { Free, Waiting, Ready };

  SlotEntry: record
    state: SlotState;
    id: Id;
    head: boolean;
    youngest: boolean;
    next: Slot;
    data: Slot;
  end;

  -- line request held by a subchannel, returned in any order
  Request: record
    valid: boolean;
    slot: Slot;
    address: Slot;
  end;

  -- AR input of one cycle: none, a read (ID, subchannel) or a DECERR line (ID)
  ArInput: 0..6;
  ArKind: enum { ArNone, ArRead, ArDecerr };

var
  slots: array[Slot] of SlotEntry;
  queue: array[Sub] of array[Slot] of Request;
  r_busy: boolean;
  r_slot: Slot;

  -- successor of the last picked slot, head from the end of this cycle
  handoff_pending: boolean;
  handoff_slot: Slot;

  -- reference: addresses of accepted lines per ID in AR order
  expected: array[Id] of array[Slot] of Slot;
  expected_count: array[Id] of Depth;

-- helpers

function KindOf(ar: ArInput): ArKind;
begin
  if ar = 0 then return ArNone; end;
  if ar <= 4 then return ArRead; end;
  return ArDecerr;
end;

function IdOf(ar: ArInput): Id;
begin
  if ar = 0 then return 0; end;
  if ar <= 4 then return (ar - 1) / 2; end;
  return ar - 5;
end;

function SubOf(ar: ArInput): Sub;
begin
  if ar = 0 | ar > 4 then return 0; end;
  return (ar - 1) % 2;
end;

procedure ClearSlot(s: Slot);
begin
  slots[s].state := Free;
  undefine slots[s].id;
  undefine slots[s].head;
  undefine slots[s].youngest;
  undefine slots[s].next;
  undefine slots[s].data;
end;

procedure ClearRequest(b: Sub; k: Slot);
begin
  queue[b][k].valid := false;
  undefine queue[b][k].slot;
  undefine queue[b][k].address;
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

function FreeRequest(b: Sub): SlotOrNone;
begin
  for k: Slot do
    if !queue[b][k].valid then
      return k;
    end;
  end;
  return SLOTS;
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
--   ar_kind, ar_id, ar_sub: the AR line presented this cycle
--   return_pick[b]: which request subchannel b returns (SLOTS for none)
--   r_pick: ready head picked for R, to show its beats from the next cycle
--           (SLOTS for none)
--   r_last: the line on R sends its last beat with RREADY high

procedure Cycle(ar: ArInput;
                return_pick0: SlotOrNone; return_pick1: SlotOrNone;
                r_pick: SlotOrNone; r_last: boolean);
var
  ar_kind: ArKind;
  ar_id: Id;
  ar_sub: Sub;
  leave_slot: Slot;
  pick_youngest: boolean;
  pick_next: Slot;
  new_slot: SlotOrNone;
  match: SlotOrNone;
  k: SlotOrNone;
  s: Slot;
  address: Slot;
begin
  ar_kind := KindOf(ar);
  ar_id := IdOf(ar);
  ar_sub := SubOf(ar);

  -- last beat of the line on R
  if r_last then
    leave_slot := r_slot;
    PopExpected(slots[leave_slot].id);
  end;

  -- pick, checked for data and order against the reference
  if r_pick != SLOTS then
    s := r_pick;
    if slots[s].state != Ready | !slots[s].head then
      error "pick of a slot that is not a ready head";
    end;
    if expected_count[slots[s].id] = 0 then
      error "R line for an ID with nothing outstanding";
    end;
    assert slots[s].data = expected[slots[s].id][0] "R line out of AR order or wrong data";
    pick_youngest := slots[s].youngest;
    if !pick_youngest then
      pick_next := slots[s].next;
    end;
  end;

  -- AR acceptance reserves a slot and links behind the youngest match
  new_slot := SLOTS;
  if ar_kind != ArNone then
    new_slot := FirstFree();
    assert new_slot != SLOTS "AR accepted without a free slot";
    match := SLOTS;
    for t: Slot do
      if slots[t].state != Free & slots[t].id = ar_id & slots[t].youngest then
        if !(PICKED_EXCLUDED & r_pick = t) then
          if match != SLOTS then
            error "two youngest slots for one ID";
          end;
          match := t;
        end;
      end;
    end;
  end;

  -- returned lines land in their slots
  if return_pick0 != SLOTS then
    s := queue[0][return_pick0].slot;
    if slots[s].state != Waiting then
      error "line returned to a slot that is not waiting";
    end;
    slots[s].state := Ready;
    slots[s].data := queue[0][return_pick0].address;
    ClearRequest(0, return_pick0);
  end;
  if return_pick1 != SLOTS then
    s := queue[1][return_pick1].slot;
    if slots[s].state != Waiting then
      error "line returned to a slot that is not waiting";
    end;
    slots[s].state := Ready;
    slots[s].data := queue[1][return_pick1].address;
    ClearRequest(1, return_pick1);
  end;

  -- new slot written
  if ar_kind != ArNone then
    s := new_slot;
    address := s;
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
      slots[s].data := address;
    else
      slots[s].state := Waiting;
      undefine slots[s].data;
      k := FreeRequest(ar_sub);
      assert k != SLOTS "subchannel request overflow";
      queue[ar_sub][k].valid := true;
      queue[ar_sub][k].slot := s;
      queue[ar_sub][k].address := address;
    end;
    PushExpected(ar_id, address);
  end;

  -- the successor read last cycle takes the head
  if handoff_pending then
    slots[handoff_slot].head := true;
    handoff_pending := false;
    undefine handoff_slot;
  end;

  -- R side state. A finished line frees its slot. A picked line gives up the
  -- head and the youngest flag at once and names its successor, if any, for
  -- the next cycle.
  if r_last then
    r_busy := false;
    undefine r_slot;
    ClearSlot(leave_slot);
  end;
  if r_pick != SLOTS then
    r_busy := true;
    r_slot := r_pick;
    slots[r_pick].head := false;
    slots[r_pick].youngest := false;
    undefine slots[r_pick].next;
    if !pick_youngest then
      handoff_pending := true;
      handoff_slot := pick_next;
    end;
  end;
end;

function CycleAllowed(ar: ArInput;
                      return_pick0: SlotOrNone; return_pick1: SlotOrNone;
                      r_pick: SlotOrNone; r_last: boolean): boolean;
begin
  if return_pick0 != SLOTS then
    if !queue[0][return_pick0].valid then return false; end;
  end;
  if return_pick1 != SLOTS then
    if !queue[1][return_pick1].valid then return false; end;
  end;

  -- one line on R at a time, the next picked as the last beat goes
  if r_last & !r_busy then return false; end;
  if r_pick != SLOTS then
    if r_busy & !r_last then return false; end;
    if slots[r_pick].state != Ready then return false; end;
    if !slots[r_pick].head then return false; end;
  end;

  -- AR is taken only with a free slot
  if ar != 0 & FirstFree() = SLOTS then return false; end;
  if KindOf(ar) = ArRead & FreeRequest(SubOf(ar)) = SLOTS then return false; end;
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

function OnR(s: Slot): boolean;
begin
  return r_busy & r_slot = s;
end;

function Leads(s: Slot): boolean;
begin
  return slots[s].head | (handoff_pending & handoff_slot = s);
end;

function CountWaiting(i: Id): Depth;
var
  n: Depth;
begin
  n := 0;
  for s: Slot do
    if slots[s].state != Free & slots[s].id = i & !OnR(s) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- the line on R has left its chain, and a successor named by the last pick
-- counts as head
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
    if slots[s].state != Free & slots[s].id = i & !OnR(s) then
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

  -- walk from the head, every busy slot of the ID is met once
  walked := 1;
  done := slots[at].youngest;
  while !done do
    at := slots[at].next;
    if slots[at].state = Free | slots[at].id != i | Leads(at) | OnR(at) | walked = SLOTS then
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
  end;
  for b: Sub do
    for k: Slot do
      ClearRequest(b, k);
    end;
  end;
  r_busy := false;
  undefine r_slot;
  handoff_pending := false;
  undefine handoff_slot;
  for i: Id do
    expected_count[i] := 0;
    for k: Slot do
      undefine expected[i][k];
    end;
  end;
end;

ruleset ar: ArInput;
        return_pick0: SlotOrNone; return_pick1: SlotOrNone;
        r_pick: SlotOrNone; r_last: boolean do
  rule "cycle"
    CycleAllowed(ar, return_pick0, return_pick1, r_pick, r_last)
  ==>
  begin
    Cycle(ar, return_pick0, return_pick1, r_pick, r_last);
  end;
end;

-- ownership

invariant "every waiting slot has exactly one request in flight"
  forall s: Slot do
    (exists b: Sub do exists k: Slot do
       queue[b][k].valid & queue[b][k].slot = s end end)
    = (slots[s].state = Waiting)
    &
    forall b: Sub do forall k: Slot do forall c: Sub do forall m: Slot do
      (queue[b][k].valid & queue[c][m].valid & queue[b][k].slot = queue[c][m].slot)
        -> (b = c & k = m)
    end end end end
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
    (slots[s].state != Free & !slots[s].youngest & !OnR(s)) ->
      (slots[slots[s].next].state != Free
       & slots[slots[s].next].id = slots[s].id
       & !Leads(slots[s].next)
       & slots[s].next != s
       & forall t: Slot do
           (t != s & slots[t].state != Free & !slots[t].youngest & !OnR(t)) ->
             slots[t].next != slots[s].next
         end)
  end;

invariant "R line in progress has left its chain"
  r_busy -> (slots[r_slot].state = Ready & !slots[r_slot].head & !slots[r_slot].youngest);

invariant "a named successor waits and is not yet head"
  handoff_pending ->
    (slots[handoff_slot].state != Free & !slots[handoff_slot].head & !OnR(handoff_slot));

-- deadlock

ruleset s: Slot do
  liveness "every accepted read leaves" slots[s].state = Free
end;
