-- Cycle-level model of one Chalcocite-L2 bank pipeline and its tables.

-- CONSTANTS
const
  CORES: 3;
  ADDRS: 3;
  WAYS: 2;                        -- one set
  STAGES: 5;                      -- P0 to P4
  REQUESTS: 2;                    -- requests per core
  FORWARD_ROW: true;              -- directory row forwarding
  VICTIM_COMPARE: true;           -- victim chosen ahead counts as a miss
  RESERVED_COMPARE: true;         -- way taken by a miss in flight counts as a miss

-- TYPES
type
  Core: scalarset(CORES);
  Addr: scalarset(ADDRS);
  WayIndex: 0..WAYS-1;
  Stage: 0..STAGES-1;
  Budget: 0..REQUESTS;

  OpKind: enum {OP_READ_SHARED, OP_READ_UNIQUE, OP_COMPLETE, OP_INSTALL};
  Holder: enum {H_NONE, H_SHARER, H_OWNER};
  MshrState: enum {MS_IDLE, MS_PARKED, MS_SNOOP, MS_SNOOP_DONE, MS_WAY, MS_FILL, MS_FILLED, MS_ISSUED};

  Row: array[Core] of Holder;

  Tag: record
    valid: boolean;
    line: Addr;
  end;

  Slot: record
    valid: boolean;
    kind: OpKind;
    core: Core;
    addr: Addr;
    tags: array[WayIndex] of Tag;           -- read register, from P2
    rows: array[WayIndex] of Row;
    hit: boolean;                           -- from P3
    way: WayIndex;
  end;

  Mshr: record
    state: MshrState;
    addr: Addr;
    kind: OpKind;
    way: WayIndex;
  end;

  Victim: record
    valid: boolean;
    line: Addr;
  end;

-- STATE
var
  window: boolean;                          -- read window this cycle
  pipe: array[Stage] of Slot;
  dataWrite: boolean;                       -- install in its data cycle
  tags: array[WayIndex] of Tag;
  rows: array[WayIndex] of Row;
  reserved: array[WayIndex] of boolean;     -- pinned by an MSHR until install
  mshr: array[Core] of Mshr;                -- one request per core
  victim: array[WayIndex] of Victim;
  budget: array[Core] of Budget;
  busy: array[Core] of boolean;             -- core has a request outstanding
  owners: array[Addr] of array[Core] of boolean;
  holds: array[Addr] of array[Core] of boolean;

-- HELPERS
-- Tag or data writes in flight block every younger issue to the set.
function Interlock(): boolean;
begin
  return dataWrite | exists s: Stage do pipe[s].valid & pipe[s].kind = OP_INSTALL end;
end;

-- The cycle in which an install writes the tag array issues nothing.
function TagWriteSlot(): boolean;
begin
  return pipe[STAGES-2].valid & pipe[STAGES-2].kind = OP_INSTALL;
end;

function VictimLine(a: Addr): boolean;
begin
  return exists w: WayIndex do victim[w].valid & victim[w].line = a end;
end;

function LineBusy(a: Addr): boolean;
begin
  return exists d: Core do
    mshr[d].state != MS_IDLE & mshr[d].state != MS_PARKED & mshr[d].addr = a
  end;
end;

-- Another ReadShared of the line is parked behind the active MSHR.
function ReaderParked(c: Core; a: Addr): boolean;
begin
  return exists d: Core do
    d != c & mshr[d].state = MS_PARKED & mshr[d].addr = a & mshr[d].kind = OP_READ_SHARED
  end;
end;

-- An MSHR waiting for snoops pins the way of its hit.
function Pinned(w: WayIndex): boolean;
begin
  return reserved[w] | victim[w].valid
         | exists d: Core do
             (mshr[d].state = MS_SNOOP | mshr[d].state = MS_SNOOP_DONE
              | (mshr[d].state = MS_ISSUED & mshr[d].kind != OP_INSTALL))
             & mshr[d].way = w
           end;
end;

procedure ClearSlot(var s: Slot);
begin
  undefine s;
  s.valid := false;
end;

procedure Issue(kind: OpKind; c: Core; a: Addr);
begin
  pipe[0].valid := true;
  pipe[0].kind := kind;
  pipe[0].core := c;
  pipe[0].addr := a;
end;

-- P4 DECISION
procedure WriteRow(w: WayIndex; r: Row);
begin
  rows[w] := r;
  if FORWARD_ROW then
    for s: Stage do
      if s >= 1 & s < STAGES-1 & pipe[s].valid then
        pipe[s].rows[w] := r;
      end;
    end;
  end;
end;

procedure GrantOwner(c: Core; a: Addr);
begin
  for d: Core do
    if d != c & owners[a][d] then
      error "two cores granted ownership of one line";
    end;
  end;
  owners[a][c] := true;
  holds[a][c] := true;
end;

procedure Park(c: Core; a: Addr; kind: OpKind);
begin
  mshr[c].state := MS_PARKED;
  mshr[c].addr := a;
  mshr[c].kind := kind;
  undefine mshr[c].way;
end;

procedure Retire(c: Core);
begin
  busy[c] := false;
end;

procedure Miss(c: Core; a: Addr; kind: OpKind);
var found: boolean;
    w: WayIndex;
begin
  -- an invalid way first
  found := false;
  for v: WayIndex do
    if !found & !Pinned(v) & !tags[v].valid then
      found := true;
      w := v;
    end;
  end;
  for v: WayIndex do
    if !found & !Pinned(v) then
      found := true;
      w := v;
    end;
  end;
  mshr[c].state := MS_WAY;
  mshr[c].addr := a;
  mshr[c].kind := kind;
  undefine mshr[c].way;
  if found then
    if tags[w].valid then
      victim[w].valid := true;
      victim[w].line := tags[w].line;
    end;
    reserved[w] := true;
    mshr[c].state := MS_FILL;
    mshr[c].way := w;
  end;
end;

procedure Decide(var op: Slot);
var r: Row;
    others: boolean;
    owner: boolean;
    c: Core;
    a: Addr;
    w: WayIndex;
begin
  c := op.core;
  a := op.addr;

  switch op.kind
  case OP_INSTALL:
    w := mshr[c].way;
    tags[w].valid := true;
    tags[w].line := a;
    for d: Core do
      r[d] := H_NONE;
    end;
    r[c] := H_OWNER;
    WriteRow(w, r);
    reserved[w] := false;
    GrantOwner(c, a);
    undefine mshr[c];
    mshr[c].state := MS_IDLE;
    Retire(c);

  case OP_COMPLETE:
    w := mshr[c].way;
    r := rows[w];
    if op.rows[w] != r then
      error "completion read a stale directory row";
    end;
    if mshr[c].kind = OP_READ_UNIQUE then
      for d: Core do
        r[d] := H_NONE;
        owners[a][d] := false;
        holds[a][d] := false;
      end;
      r[c] := H_OWNER;
      GrantOwner(c, a);
    else
      for d: Core do
        if r[d] = H_OWNER then
          r[d] := H_SHARER;
          owners[a][d] := false;
        end;
      end;
      r[c] := H_SHARER;
      holds[a][c] := true;
    end;
    WriteRow(w, r);
    undefine mshr[c];
    mshr[c].state := MS_IDLE;
    Retire(c);

  else
    -- request or replay
    if op.hit then
      if tags[op.way].valid != op.tags[op.way].valid
         | (tags[op.way].valid & tags[op.way].line != op.tags[op.way].line) then
        error "hit decided on a stale tag row";
      end;
      if op.rows[op.way] != rows[op.way] then
        error "decision read a stale directory row";
      end;
    end;

    if LineBusy(a) then
      Park(c, a, op.kind);
    elsif op.hit & VICTIM_COMPARE & victim[op.way].valid & victim[op.way].line = a then
      Park(c, a, op.kind);
    elsif op.hit & RESERVED_COMPARE & reserved[op.way] then
      Park(c, a, op.kind);
    elsif op.hit then
      if reserved[op.way] | VictimLine(a) then
        error "hit granted on a line that is being evicted";
      end;
      r := op.rows[op.way];
      others := false;
      owner := false;
      for d: Core do
        if d != c & r[d] != H_NONE then
          others := true;
          if r[d] = H_OWNER then
            owner := true;
          end;
        end;
      end;
      if !others & op.kind = OP_READ_SHARED & ReaderParked(c, a) then
        r[c] := H_SHARER;
        WriteRow(op.way, r);
        holds[a][c] := true;
        Retire(c);
      elsif !others then
        r[c] := H_OWNER;
        WriteRow(op.way, r);
        GrantOwner(c, a);
        Retire(c);
      elsif op.kind = OP_READ_SHARED & !owner then
        r[c] := H_SHARER;
        WriteRow(op.way, r);
        holds[a][c] := true;
        Retire(c);
      else
        mshr[c].state := MS_SNOOP;
        mshr[c].addr := a;
        mshr[c].kind := op.kind;
        mshr[c].way := op.way;
      end;
    elsif VictimLine(a) then
      Park(c, a, op.kind);
    else
      Miss(c, a, op.kind);
    end;
  end;
end;

-- ONE CYCLE
-- The arbiter picks at most one operation, then every stage moves on.
-- A read of the tag or directory array returns the row as it was before
-- this cycle's write.
procedure Cycle();
var last: Slot;
begin
  last := pipe[STAGES-1];

  -- P3 compare
  if pipe[3].valid & pipe[3].kind != OP_INSTALL & pipe[3].kind != OP_COMPLETE then
    pipe[3].hit := false;
    for w: WayIndex do
      if pipe[3].tags[w].valid & pipe[3].tags[w].line = pipe[3].addr then
        pipe[3].hit := true;
        pipe[3].way := w;
      end;
    end;
  end;

  -- P1 array read
  if pipe[1].valid then
    pipe[1].tags := tags;
    pipe[1].rows := rows;
  end;

  -- P4 decision and writes
  dataWrite := false;
  if last.valid then
    Decide(last);
    if last.kind = OP_INSTALL then
      dataWrite := true;
    end;
  end;

  for s: Stage do
    if s > 0 then
      pipe[STAGES - s] := pipe[STAGES - 1 - s];
    end;
  end;
  ClearSlot(pipe[0]);

  window := !window;
end;

-- START
startstate
begin
  window := true;
  dataWrite := false;
  for s: Stage do
    ClearSlot(pipe[s]);
  end;
  for w: WayIndex do
    undefine tags[w];
    tags[w].valid := false;
    for c: Core do
      rows[w][c] := H_NONE;
    end;
    reserved[w] := false;
    undefine victim[w];
    victim[w].valid := false;
  end;
  for c: Core do
    undefine mshr[c];
    mshr[c].state := MS_IDLE;
  end;
  for a: Addr do
    for c: Core do
      owners[a][c] := false;
      holds[a][c] := false;
    end;
  end;
  for c: Core do
    budget[c] := REQUESTS;
    busy[c] := false;
  end;
end;

-- ARBITER CHOICES
ruleset c: Core; a: Addr do

  rule "issue ReadShared"
    window & !busy[c] & budget[c] > 0 & !holds[a][c]
    & !Interlock() & !TagWriteSlot()
  ==>
  begin
    budget[c] := budget[c] - 1;
    busy[c] := true;
    Issue(OP_READ_SHARED, c, a);
    Cycle();
  end;

  rule "issue ReadUnique"
    window & !busy[c] & budget[c] > 0 & !holds[a][c]
    & !Interlock() & !TagWriteSlot()
  ==>
  begin
    budget[c] := budget[c] - 1;
    busy[c] := true;
    Issue(OP_READ_UNIQUE, c, a);
    Cycle();
  end;

end;

ruleset c: Core do

  -- Parked requests replay once the line and its victim are free.
  rule "issue replay"
    window & mshr[c].state = MS_PARKED
    & !LineBusy(mshr[c].addr) & !VictimLine(mshr[c].addr)
    & !Interlock() & !TagWriteSlot()
  ==>
  var a: Addr;
      kind: OpKind;
  begin
    a := mshr[c].addr;
    kind := mshr[c].kind;
    undefine mshr[c];
    mshr[c].state := MS_IDLE;
    Issue(kind, c, a);
    Cycle();
  end;

  rule "snoop responses arrive"
    mshr[c].state = MS_SNOOP
  ==>
  begin
    mshr[c].state := MS_SNOOP_DONE;
  end;

  rule "issue completion"
    window & mshr[c].state = MS_SNOOP_DONE
    & !Interlock() & !TagWriteSlot()
  ==>
  begin
    mshr[c].state := MS_ISSUED;
    Issue(OP_COMPLETE, c, mshr[c].addr);
    Cycle();
  end;

  rule "miss takes way"
    mshr[c].state = MS_WAY & exists w: WayIndex do !Pinned(w) end
  ==>
  var a: Addr;
      kind: OpKind;
  begin
    a := mshr[c].addr;
    kind := mshr[c].kind;
    undefine mshr[c];
    mshr[c].state := MS_IDLE;
    Miss(c, a, kind);
  end;

  rule "fill arrives"
    mshr[c].state = MS_FILL
  ==>
  begin
    mshr[c].state := MS_FILLED;
  end;

  rule "issue install"
    !window & mshr[c].state = MS_FILLED
    & !Interlock() & !TagWriteSlot()
  ==>
  begin
    mshr[c].state := MS_ISSUED;
    mshr[c].kind := OP_INSTALL;
    Issue(OP_INSTALL, c, mshr[c].addr);
    Cycle();
  end;

end;

-- Back-invalidation finished. The holders of the line lose their copies.
ruleset w: WayIndex do
  rule "victim retires"
    victim[w].valid
  ==>
  begin
    for c: Core do
      owners[victim[w].line][c] := false;
      holds[victim[w].line][c] := false;
    end;
    undefine victim[w];
    victim[w].valid := false;
  end;
end;

rule "idle cycle"
  exists s: Stage do pipe[s].valid end | dataWrite | !window
  | exists c: Core do mshr[c].state != MS_IDLE end
==>
begin
  Cycle();
end;

rule "end of test"
  forall c: Core do budget[c] = 0 & !busy[c] end
==>
begin
end;

-- INVARIANTS
invariant "at most one owner per line"
  forall a: Addr do
    forall c: Core do
      owners[a][c] -> forall d: Core do d != c -> !holds[a][d] end
    end
  end;

-- Every copy is in the tags with a matching row, or in a victim entry.
invariant "inclusion"
  forall a: Addr do
    forall c: Core do
      holds[a][c]
      ->
      (VictimLine(a)
       | exists w: WayIndex do
           tags[w].valid & tags[w].line = a & !reserved[w]
           & rows[w][c] != H_NONE
           & (owners[a][c] -> rows[w][c] = H_OWNER)
         end)
    end
  end;

ruleset c: Core do
  liveness "every request retires" !busy[c];
end;
