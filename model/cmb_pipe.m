-- Subchannel insertion, hazard and issue pipeline, one step per clock cycle

const
  READS: 2;
  WRITES: 2;
  ENTRIES: 4;
  LINES: 2;
  BUFFERS: 2;

  -- The arbiter presents partial writes only (buffer starvation run).
  PARTIAL_ONLY: false;

  -- Insertion does not record a write broadcast in the same cycle.
  -- Setting this false gives the broadcast race counterexample.
  BROADCAST_EXCLUDED: true;

  -- A merge read that can get no merge buffer does not ask for ACT or PRE.
  -- Setting this false gives the merge buffer starvation counterexample.
  BLOCKED_MERGE_IDLE: true;

type
  ReadIndex: 0..READS-1;
  WriteIndex: 0..WRITES-1;
  BufferIndex: 0..BUFFERS-1;
  Line: 0..LINES-1;
  Row: 0..1;

  -- entry names used by the pipeline: reads 0..2, writes 3..5, 6 is none
  Entry: 0..ENTRIES;

  -- versions count a line's writes still ahead of memory, 0 is memory itself
  Version: 0..WRITES;

  WriteKind: enum { Full, Partial, Scrub };
  MergeState: enum { MergeWaiting, MergeReady, MergeDrop };

  WriteEntry: record
    valid: boolean;
    kind: WriteKind;
    line: Line;
    has_dep: boolean;
    dep: WriteIndex;
    latest: boolean;
    version: Version;
    merge: MergeState;
    has_buffer: boolean;
    buffer: BufferIndex;
  end;

  ReadEntry: record
    valid: boolean;
    merge: boolean;
    line: Line;
    has_dep: boolean;
    dep: WriteIndex;
    expect: Version;
    partner: WriteIndex;
  end;

  MergeBuffer: record
    busy: boolean;
    owner: WriteIndex;
    filled: boolean;
    fresh: boolean;
  end;

  -- request presented by the port arbiter: 0 none, then read, full write,
  -- partial write and scrub for each line
  Insert: 0..4*LINES;
  InsertKind: enum { InsertNone, InsertRead, InsertFull, InsertPartial, InsertScrub };

  -- packer outcome for the stage three pick and the bank command of the
  -- cycle, a PRE or ACT only goes out in a cycle without a CAS
  PackAction: enum { Withhold, Place, PlaceClean };
  BankAction: enum { BankIdle, BankPre, BankAct };
  Step: 0..4;

  -- 0 closed, 1 row 0 open, 2 row 1 open
  BankState: 0..2;

var
  reads: array[ReadIndex] of ReadEntry;
  writes: array[WriteIndex] of WriteEntry;
  buffers: array[BufferIndex] of MergeBuffer;
  bank: BankState;

  -- pipeline registers
  eligible: array[0..ENTRIES-1] of boolean;
  stage3: Entry;

  -- age order of queued entries, oldest first
  age: array[0..ENTRIES-1] of 0..ENTRIES-1;
  age_count: 0..ENTRIES;

  -- reference: versioned writes per line not yet in memory
  pending: array[Line] of Version;

-- decoding

function KindOf(x: Insert): InsertKind;
begin
  if x = 0 then return InsertNone; end;
  if x <= LINES then return InsertRead; end;
  if x <= 2*LINES then return InsertFull; end;
  if x <= 3*LINES then return InsertPartial; end;
  return InsertScrub;
end;

function LineOf(x: Insert): Line;
begin
  if x = 0 then return 0; end;
  return (x - 1) % LINES;
end;

-- the last line sits in row 1 of the bank, the others share row 0
function RowOf(l: Line): Row;
begin
  if l = LINES - 1 then return 1; end;
  return 0;
end;

function RowOpen(l: Line): boolean;
begin
  return bank = RowOf(l) + 1;
end;

function IsRead(e: Entry): boolean;
begin
  return e < READS;
end;

function EntryValid(e: Entry): boolean;
begin
  if e = ENTRIES then return false; end;
  if e < READS then return reads[e].valid; end;
  return writes[e - READS].valid;
end;

function EntryLine(e: Entry): Line;
begin
  if e < READS then return reads[e].line; end;
  return writes[e - READS].line;
end;

function FreeBuffer(): 0..BUFFERS;
begin
  for b: BufferIndex do
    if !buffers[b].busy then return b; end;
  end;
  return BUFFERS;
end;

function FreeRead(): 0..READS;
begin
  for i: ReadIndex do
    if !reads[i].valid then return i; end;
  end;
  return READS;
end;

function FreeWrite(): 0..WRITES;
begin
  for j: WriteIndex do
    if !writes[j].valid then return j; end;
  end;
  return WRITES;
end;

-- a merge read can issue once it owns a buffer or one is free
function MergeCanGetBuffer(i: ReadIndex): boolean;
begin
  return writes[reads[i].partner].has_buffer | FreeBuffer() != BUFFERS;
end;

-- stage one eligibility, from registered state
function Ready(e: Entry): boolean;
begin
  if !EntryValid(e) then return false; end;
  if e < READS then
    return !reads[e].has_dep & RowOpen(reads[e].line);
  end;
  if writes[e - READS].has_dep | !RowOpen(writes[e - READS].line) then return false; end;
  if writes[e - READS].kind = Full then return true; end;
  return writes[e - READS].merge = MergeReady;
end;

-- an entry asks the bank for its row when nothing but the row holds it back
function Requesting(e: Entry): boolean;
begin
  if e < READS then
    if reads[e].has_dep then return false; end;
    if reads[e].merge & BLOCKED_MERGE_IDLE then
      return MergeCanGetBuffer(e);
    end;
    return true;
  end;
  if writes[e - READS].has_dep then return false; end;
  if writes[e - READS].kind = Full then return true; end;
  return writes[e - READS].merge = MergeReady;
end;

-- oldest requesting entry, ACT opens its row
function ActRow(): 0..2;
begin
  for k := 0 to ENTRIES - 1 do
    if k < age_count then
      if Requesting(age[k]) then
        return RowOf(EntryLine(age[k]));
      end;
    end;
  end;
  return 2;
end;

-- a requesting entry needs another row, so PRE may go out
function MissQueued(): boolean;
begin
  for e := 0 to ENTRIES - 1 do
    if EntryValid(e) then
      if Requesting(e) & !RowOpen(EntryLine(e)) then return true; end;
    end;
  end;
  return false;
end;

-- the write whose index is broadcast this cycle, WRITES for none
function DroppingScrub(): 0..WRITES;
begin
  for j: WriteIndex do
    if writes[j].valid then
      if writes[j].kind = Scrub then
        if writes[j].merge = MergeDrop then return j; end;
      end;
    end;
  end;
  return WRITES;
end;

function PendingCount(l: Line): Version;
var
  n: Version;
begin
  n := 0;
  for j: WriteIndex do
    if writes[j].valid then
      if writes[j].line = l & writes[j].kind != Scrub then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- state updates

procedure AgeRemove(e: Entry);
var
  found: boolean;
begin
  found := false;
  for k := 0 to ENTRIES - 2 do
    if k < age_count then
      if age[k] = e then found := true; end;
      if found & k + 1 < age_count then
        age[k] := age[k + 1];
      end;
    end;
  end;
  if age_count > 0 then
    if age[age_count - 1] = e then found := true; end;
  end;
  assert found "freed entry missing from the age order";
  age_count := age_count - 1;
  undefine age[age_count];
end;

procedure AgeAppend(e: Entry);
begin
  assert age_count < ENTRIES "age order overflow";
  age[age_count] := e;
  age_count := age_count + 1;
end;

procedure ClearRead(i: ReadIndex);
begin
  reads[i].valid := false;
  undefine reads[i].merge;
  undefine reads[i].line;
  undefine reads[i].has_dep;
  undefine reads[i].dep;
  undefine reads[i].expect;
  undefine reads[i].partner;
end;

procedure ClearWrite(j: WriteIndex);
begin
  writes[j].valid := false;
  undefine writes[j].kind;
  undefine writes[j].line;
  undefine writes[j].has_dep;
  undefine writes[j].dep;
  undefine writes[j].latest;
  undefine writes[j].version;
  undefine writes[j].merge;
  undefine writes[j].has_buffer;
  undefine writes[j].buffer;
end;

procedure ClearBuffer(b: BufferIndex);
begin
  buffers[b].busy := false;
  undefine buffers[b].owner;
  undefine buffers[b].filled;
  undefine buffers[b].fresh;
end;

-- dependants of a write are released when its index is broadcast
procedure Broadcast(j: WriteIndex);
begin
  for i: ReadIndex do
    if reads[i].valid then
      if reads[i].has_dep then
        if reads[i].dep = j then
          reads[i].has_dep := false;
          undefine reads[i].dep;
        end;
      end;
    end;
  end;
  for k: WriteIndex do
    if writes[k].valid then
      if writes[k].has_dep then
        if writes[k].dep = j then
          writes[k].has_dep := false;
          undefine writes[k].dep;
        end;
      end;
    end;
  end;
end;

procedure RetireWrite(j: WriteIndex);
begin
  if writes[j].kind != Full then
    if writes[j].has_buffer then
      ClearBuffer(writes[j].buffer);
    end;
  end;
  AgeRemove(j + READS);
  ClearWrite(j);
end;

-- memory takes a versioned write: every version of the line moves down one
procedure MemoryWrite(l: Line);
begin
  pending[l] := pending[l] - 1;
  for k: WriteIndex do
    if writes[k].valid then
      if writes[k].line = l & writes[k].kind != Scrub then
        writes[k].version := writes[k].version - 1;
      end;
    end;
  end;
  for i: ReadIndex do
    if reads[i].valid then
      if !reads[i].merge & reads[i].line = l & reads[i].expect > 0 then
        reads[i].expect := reads[i].expect - 1;
      end;
    end;
  end;
  for b: BufferIndex do
    if buffers[b].busy then
      if buffers[b].filled then
        if writes[buffers[b].owner].line = l then
          buffers[b].fresh := false;
        end;
      end;
    end;
  end;
end;

-- one clock cycle
function PackOf(x: Step): PackAction;
begin
  if x = 3 then return Place; end;
  if x = 4 then return PlaceClean; end;
  return Withhold;
end;

function BankOf(x: Step): BankAction;
begin
  if x = 1 then return BankPre; end;
  if x = 2 then return BankAct; end;
  return BankIdle;
end;

procedure Cycle(insert: Insert; pick: Entry; step: Step);
var
  pack: PackAction;
  bank_action: BankAction;
  next_eligible: array[0..ENTRIES-1] of boolean;
  kind: InsertKind;
  l: Line;
  broadcast: 0..WRITES;
  issued: Entry;
  match: 0..WRITES;
  ri: 0..READS;
  wi: 0..WRITES;
  b: 0..BUFFERS;
  j: WriteIndex;
  i: ReadIndex;
  act_row: 0..2;
  dropping: 0..WRITES;
begin
  pack := PackOf(step);
  bank_action := BankOf(step);

  -- stage one, from registered state
  for e := 0 to ENTRIES - 1 do
    next_eligible[e] := Ready(e);
  end;

  -- insertion compare against latest-for-line writes, registered state
  kind := KindOf(insert);
  l := LineOf(insert);
  match := WRITES;
  if kind != InsertNone then
    for k: WriteIndex do
      if writes[k].valid then
        if writes[k].latest & writes[k].line = l then
          if match != WRITES then
            error "two writes marked latest for one line";
          end;
          match := k;
        end;
      end;
    end;
    ri := FreeRead();
    wi := FreeWrite();
  end;
  act_row := ActRow();
  dropping := DroppingScrub();

  -- stage three, the packer places or withholds last cycle's pick
  broadcast := WRITES;
  issued := ENTRIES;
  if stage3 != ENTRIES & pack != Withhold then
    issued := stage3;
    if IsRead(issued) then
      i := issued;
      if !reads[i].valid then
        error "RD for an empty read entry";
      end;
      if reads[i].merge then
        j := reads[i].partner;
        if !writes[j].has_buffer then
          error "merge read placed without a buffer";
        end;
        b := writes[j].buffer;
        if buffers[b].filled then
          error "merge data into a filled buffer";
        end;
        buffers[b].filled := true;
        buffers[b].fresh := true;
        if pack = PlaceClean then
          writes[j].merge := MergeDrop;
        else
          writes[j].merge := MergeReady;
        end;
      else
        assert reads[i].expect = 0 "read returns data older than a write inserted before it";
      end;
      AgeRemove(i);
      ClearRead(i);
    else
      j := issued - READS;
      if !writes[j].valid then
        error "WR for an empty write entry";
      end;
      if writes[j].has_dep then
        error "WR issued with a dependency outstanding";
      end;
      if writes[j].kind != Full then
        if !writes[j].has_buffer then
          error "merging write issued without a buffer";
        end;
        b := writes[j].buffer;
        assert buffers[b].filled & buffers[b].fresh "merged line is stale";
      end;
      if writes[j].kind != Scrub then
        assert writes[j].version = 1 "write reaches memory out of order";
        MemoryWrite(writes[j].line);
      end;
      broadcast := j;
    end;
  end;

  -- a scrub whose merge read was clean is dropped in a cycle without a WR
  if broadcast = WRITES then
    broadcast := dropping;
    if broadcast != WRITES then
      assert buffers[writes[broadcast].buffer].filled "scrub dropped before its merge data";
    end;
  end;

  -- WR issue or drop broadcast, the entry is freed after it
  if broadcast != WRITES then
    Broadcast(broadcast);
  end;

  -- stage two, any eligible entry not already in stage three
  if pick != ENTRIES then
    if IsRead(pick) then
      if reads[pick].merge then
        j := reads[pick].partner;
        if !writes[j].has_buffer then
          b := FreeBuffer();
          assert b != BUFFERS "merge read picked without a free buffer";
          buffers[b].busy := true;
          buffers[b].owner := j;
          buffers[b].filled := false;
          undefine buffers[b].fresh;
          writes[j].has_buffer := true;
          writes[j].buffer := b;
        end;
      end;
    end;
  end;
  if pick != ENTRIES & pick = issued then
    error "entry picked while it issues";
  end;
  stage3 := pick;

  if broadcast != WRITES then
    RetireWrite(broadcast);
  end;

  -- bank command
  if bank_action = BankPre then
    bank := 0;
  elsif bank_action = BankAct then
    bank := act_row + 1;
  end;

  -- insertion writes the new entries
  if kind != InsertNone then
    if BROADCAST_EXCLUDED & match = broadcast then
      match := WRITES;
    end;

    if kind != InsertRead then
      assert wi != WRITES "write inserted into a full queue";
      writes[wi].valid := true;
      writes[wi].line := l;
      writes[wi].latest := true;
      writes[wi].has_dep := match != WRITES;
      if match != WRITES then
        writes[wi].dep := match;
        writes[match].latest := false;
      else
        undefine writes[wi].dep;
      end;
      undefine writes[wi].has_buffer;
      undefine writes[wi].buffer;
      if kind = InsertFull then
        writes[wi].kind := Full;
        undefine writes[wi].merge;
        undefine writes[wi].has_buffer;
      else
        if kind = InsertPartial then
          writes[wi].kind := Partial;
        else
          writes[wi].kind := Scrub;
        end;
        writes[wi].merge := MergeWaiting;
        writes[wi].has_buffer := false;
      end;
      if kind = InsertScrub then
        undefine writes[wi].version;
      else
        assert pending[l] < WRITES "reference overflow";
        pending[l] := pending[l] + 1;
        writes[wi].version := pending[l];
      end;
      AgeAppend(wi + READS);
    end;

    if kind != InsertFull then
      assert ri != READS "read inserted into a full queue";
      reads[ri].valid := true;
      reads[ri].line := l;
      reads[ri].has_dep := match != WRITES;
      if match != WRITES then
        reads[ri].dep := match;
      else
        undefine reads[ri].dep;
      end;
      if kind = InsertRead then
        reads[ri].merge := false;
        reads[ri].expect := pending[l];
        undefine reads[ri].partner;
      else
        reads[ri].merge := true;
        reads[ri].partner := wi;
        undefine reads[ri].expect;
      end;
      AgeAppend(ri);
    end;
  end;

  for e := 0 to ENTRIES - 1 do
    eligible[e] := next_eligible[e];
  end;
end;

function CycleAllowed(insert: Insert; pick: Entry; step: Step): boolean;
begin
  -- arbiter grants only with queue space
  if insert != 0 then
    if PARTIAL_ONLY & KindOf(insert) != InsertPartial then return false; end;
    if KindOf(insert) != InsertFull & FreeRead() = READS then return false; end;
    if KindOf(insert) != InsertRead & FreeWrite() = WRITES then return false; end;
  end;

  -- packer
  if stage3 = ENTRIES then
    if step >= 3 then return false; end;
  else
    if step >= 3 & !RowOpen(EntryLine(stage3)) then return false; end;
    if step = 4 then
      if !IsRead(stage3) then return false; end;
      if !reads[stage3].merge then return false; end;
      if writes[reads[stage3].partner].kind != Scrub then return false; end;
    end;
  end;

  -- stage two
  if pick != ENTRIES then
    if !eligible[pick] | pick = stage3 then return false; end;
    if !EntryValid(pick) then return false; end;
    if IsRead(pick) then
      if reads[pick].merge & !MergeCanGetBuffer(pick) then return false; end;
    end;
  end;

  -- bank
  if step = 1 then
    if bank = 0 then return false; end;
    if !MissQueued() then return false; end;
  end;
  if step = 2 then
    if bank != 0 then return false; end;
    if ActRow() = 2 then return false; end;
  end;
  return true;
end;

startstate
begin
  for i: ReadIndex do
    ClearRead(i);
  end;
  for j: WriteIndex do
    ClearWrite(j);
  end;
  for b: BufferIndex do
    ClearBuffer(b);
  end;
  bank := 0;
  for e := 0 to ENTRIES - 1 do
    eligible[e] := false;
    undefine age[e];
  end;
  stage3 := ENTRIES;
  age_count := 0;
  for l: Line do
    pending[l] := 0;
  end;
end;

ruleset insert: Insert; pick: Entry; step: Step do
  rule "cycle"
    CycleAllowed(insert, pick, step)
  ==>
  begin
    Cycle(insert, pick, step);
  end;
end;

-- ownership

invariant "dependencies point to a queued write of the same line"
  (forall i: ReadIndex do
     (reads[i].valid & reads[i].has_dep) ->
       (writes[reads[i].dep].valid & writes[reads[i].dep].line = reads[i].line)
   end)
  &
  (forall j: WriteIndex do
     (writes[j].valid & writes[j].has_dep) ->
       (writes[writes[j].dep].valid & writes[writes[j].dep].line = writes[j].line
        & writes[j].dep != j)
   end);

invariant "one latest write per busy line"
  forall l: Line do
    forall j: WriteIndex do
      (writes[j].valid & writes[j].line = l) ->
        exists k: WriteIndex do
          writes[k].valid & writes[k].line = l & writes[k].latest
          & forall m: WriteIndex do
              (writes[m].valid & writes[m].line = l & writes[m].latest) -> m = k
            end
        end
    end
  end;

invariant "buffers are owned exactly once"
  (forall b: BufferIndex do
     buffers[b].busy ->
       (writes[buffers[b].owner].valid
        & writes[buffers[b].owner].kind != Full
        & writes[buffers[b].owner].has_buffer
        & writes[buffers[b].owner].buffer = b)
   end)
  &
  (forall j: WriteIndex do
     (writes[j].valid & writes[j].kind != Full) ->
       (writes[j].has_buffer -> (buffers[writes[j].buffer].busy & buffers[writes[j].buffer].owner = j))
   end);

invariant "every waiting merge has exactly one merge read"
  forall j: WriteIndex do
    (writes[j].valid & writes[j].kind != Full) ->
      ((writes[j].merge = MergeWaiting) =
        exists i: ReadIndex do reads[i].valid & reads[i].merge & reads[i].partner = j end)
  end
  &
  forall i: ReadIndex do
    (reads[i].valid & reads[i].merge) ->
      (writes[reads[i].partner].valid & writes[reads[i].partner].line = reads[i].line
       & writes[reads[i].partner].kind != Full
       & forall k: ReadIndex do
           (k != i & reads[k].valid & reads[k].merge) -> reads[k].partner != reads[i].partner
         end)
  end;

invariant "pending writes per line match the reference"
  forall l: Line do
    forall j: WriteIndex do
      (writes[j].valid & writes[j].line = l & writes[j].kind != Scrub) ->
        (writes[j].version >= 1 & writes[j].version <= pending[l]
         & forall k: WriteIndex do
             (k != j & writes[k].valid & writes[k].line = l & writes[k].kind != Scrub)
               -> writes[k].version != writes[j].version
           end)
    end
  end;

invariant "pending count matches the queue"
  forall l: Line do
    pending[l] = PendingCount(l)
  end;

invariant "stage three holds a queued entry"
  stage3 != ENTRIES -> EntryValid(stage3);

invariant "age order holds every queued entry once"
  forall e: 0..ENTRIES-1 do
    EntryValid(e) = exists k: 0..ENTRIES-1 do k < age_count & age[k] = e end
  end;

-- deadlock

liveness "the queues drain" forall e: 0..ENTRIES-1 do !EntryValid(e) end;
