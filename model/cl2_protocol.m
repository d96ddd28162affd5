-- Message-level MESI protocol of one Chalcocite-L2 bank, its L1s, the I/O port and maintenance.

-- CONSTANTS
const
  CORES: 3;
  ADDRS: 2;
  SRSP_CREDITS: 1;                -- the core's two, less the one in the slot
  IO_PORT: false;
  MAINTENANCE: false;
  ACTIVE: 2;                      -- requesters with an operation outstanding
  WAITERS: CORES + 2;             -- every core, the I/O port and maintenance

-- TYPES
type
  Core: scalarset(CORES);
  Addr: scalarset(ADDRS);
  -- Values are named relative to the last write of the line: LATEST or an
  -- older one. A write makes every other copy of its line OLD.
  Value: enum {OLD, LATEST};
  SrspCount: 0..SRSP_CREDITS;
  ChainIndex: 0..WAITERS-1;
  ChainCount: 0..WAITERS;

  L1State: enum {
    L1_I, L1_S, L1_E, L1_M,
    L1_IS_D,                      -- ReadShared sent
    L1_IM_D,                      -- ReadUnique sent
    L1_SM_W,                      -- CleanUnique sent, copy still held
    L1_IM_W,                      -- CleanUnique sent, copy lost to a snoop
    L1_WB_W,                      -- WriteBack or Evict sent, waiting for WbAck
    L1_AS_W,                      -- AMO sent, S copy still held
    L1_AI_W                       -- AMO sent, no copy
  };

  ReqOp: enum {
    READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, AMO,
    IO_READ, IO_WRITE_FULL, IO_WRITE_PART,
    MAINT_CLEAN, MAINT_INVAL
  };
  SnpOp: enum {SNP_SHARED, SNP_INVALIDATE};
  SrspOp: enum {RESP_I, RESP_S, RESP_I_DATA, RESP_S_DATA, WRITE_BACK, EVICT};
  RspOp: enum {DATA_SHARED, DATA_UNIQUE, UPGRADE_ACK};

  Holder: enum {H_NONE, H_SHARER, H_OWNER};

  -- A writeback or evict that meets a snoop to the same core marks the snoop
  -- done, and the core's later "I, no data" response only closes it.
  SnoopStatus: enum {SN_NONE, SN_PEND, SN_SENT, SN_PEND_DONE, SN_SENT_DONE};

  MshrState: enum {
    MS_IDLE,
    MS_WAY,                       -- miss waiting for a way
    MS_VIC,                       -- miss waiting for a victim entry of its line
    MS_AR,                        -- miss waiting to read memory
    MS_FILL,                      -- line buffer holds the line
    MS_SNOOP,                     -- hit waiting for snoop responses
    MS_CLEAN,                     -- clean waiting to write memory
    MS_DRAIN                      -- maintenance waiting for the victim entry
  };

  Role: enum {RQ_NONE, RQ_WAIT};
  WayState: enum {WAY_EMPTY, WAY_VALID, WAY_RESERVED};

  L1Line: record
    state: L1State;
    data: Value;
  end;

  Mshr: record
    state: MshrState;
    op: ReqOp;
    role: array[Core] of Role;
    closed: boolean;              -- no more merging, grant type fixed
    shared: boolean;
    installed: boolean;
    data: Value;
    dirty: boolean;
    holder: array[Core] of Holder;     -- directory state until install
    snoop: array[Core] of SnoopStatus;
    snpOp: SnpOp;
  end;

  ChainEntry: record
    core: Core;                   -- core requests only
    op: ReqOp;
  end;

  Chain: record
    count: ChainCount;
    entry: array[ChainIndex] of ChainEntry;
  end;

  Victim: record
    valid: boolean;
    data: Value;
    dirty: boolean;
    snoop: array[Core] of SnoopStatus;
  end;

  -- One set of one way, so the two lines evict each other.
  Way: record
    state: WayState;
    line: Addr;
    data: Value;
    dirty: boolean;
    holder: array[Core] of Holder;
  end;

  SrspMsg: record
    op: SrspOp;
    addr: Addr;
    data: Value;
  end;

  SrspQueue: record
    count: SrspCount;
    entry: array[0..SRSP_CREDITS-1] of SrspMsg;
  end;

  RspMsg: record
    valid: boolean;
    op: RspOp;
    data: Value;
  end;

  WriteEntry: record
    valid: boolean;
    data: Value;
  end;

-- STATE
var
  l1: array[Core] of array[Addr] of L1Line;

  rsp: array[Core] of array[Addr] of RspMsg;
  srsp: array[Core] of SrspQueue;

  ioBusy: boolean;                -- one I/O transaction at a time
  maintBusy: boolean;             -- one maintenance operation at a time

  way: Way;
  mshr: array[Addr] of Mshr;
  chain: array[Addr] of Chain;
  victim: array[Addr] of Victim;
  tracker: array[Addr] of array[Core] of 0..1;   -- grants without CompAck

  mem: array[Addr] of Value;
  wtab: array[Addr] of WriteEntry;

-- HELPERS
function Valid(s: L1State): boolean;
begin
  return s = L1_S | s = L1_E | s = L1_M | s = L1_SM_W | s = L1_AS_W;
end;

function Stable(s: L1State): boolean;
begin
  return s = L1_I | s = L1_S | s = L1_E | s = L1_M;
end;

function CoreOp(op: ReqOp): boolean;
begin
  return op = READ_SHARED | op = READ_UNIQUE | op = CLEAN_UNIQUE | op = AMO;
end;

function MaintOp(op: ReqOp): boolean;
begin
  return op = MAINT_CLEAN | op = MAINT_INVAL;
end;

function Resident(a: Addr): boolean;
begin
  return way.state = WAY_VALID & way.line = a;
end;

function Missing(a: Addr): boolean;
begin
  return mshr[a].state = MS_WAY | mshr[a].state = MS_VIC
         | mshr[a].state = MS_AR | mshr[a].state = MS_FILL;
end;

function Pending(s: SnoopStatus): boolean;
begin
  return s = SN_PEND | s = SN_SENT;
end;

function SrspRoom(c: Core): boolean;
begin
  return srsp[c].count < SRSP_CREDITS;
end;

-- One transaction at a time per core.
function Busy(c: Core): boolean;
begin
  return exists b: Addr do !Stable(l1[c][b].state) end;
end;

function Active(): ChainCount;
var n: 0..WAITERS;
begin
  n := 0;
  for d: Core do
    if Busy(d) then
      n := n + 1;
    end;
  end;
  if ioBusy then
    n := n + 1;
  end;
  if maintBusy then
    n := n + 1;
  end;
  return n;
end;

function MayStart(c: Core): boolean;
begin
  return !Busy(c) & Active() < ACTIVE;
end;

-- Memory, or the write on its way there, holds the latest data.
function MemoryCurrent(a: Addr): boolean;
begin
  if wtab[a].valid then
    return wtab[a].data = LATEST;
  end;
  return mem[a] = LATEST;
end;

procedure SrspPush(c: Core; op: SrspOp; a: Addr; d: Value);
begin
  srsp[c].entry[srsp[c].count].op := op;
  srsp[c].entry[srsp[c].count].addr := a;
  srsp[c].entry[srsp[c].count].data := d;
  srsp[c].count := srsp[c].count + 1;
end;

procedure SrspPushNoData(c: Core; op: SrspOp; a: Addr);
begin
  srsp[c].entry[srsp[c].count].op := op;
  srsp[c].entry[srsp[c].count].addr := a;
  undefine srsp[c].entry[srsp[c].count].data;
  srsp[c].count := srsp[c].count + 1;
end;

-- An L1 takes a grant and returns its CompAck at once.
procedure L1Receive(c: Core; a: Addr; op: RspOp; d: Value);
begin
  if op != UPGRADE_ACK then
    assert d = LATEST "load misses the latest write";
  end;

  switch l1[c][a].state
  case L1_IS_D:
    if op = DATA_SHARED then
      l1[c][a].state := L1_S;
    elsif op = DATA_UNIQUE then
      l1[c][a].state := L1_E;
    else
      error "unexpected response to ReadShared";
    end;
    l1[c][a].data := d;
  case L1_IM_D, L1_IM_W:
    if op != DATA_UNIQUE then
      error "unexpected response to ReadUnique or lost CleanUnique";
    end;
    l1[c][a].state := L1_E;
    l1[c][a].data := d;
  case L1_SM_W:
    if op != UPGRADE_ACK then
      error "unexpected response to CleanUnique";
    end;
    l1[c][a].state := L1_E;
  else
    error "response in a stable state";
  end;

  -- CompAck
  if tracker[a][c] = 0 then
    error "CompAck without a tracker entry";
  end;
  tracker[a][c] := tracker[a][c] - 1;
end;

-- Every grant takes a tracker entry that lives until its CompAck.
procedure Grant(c: Core; a: Addr; op: RspOp; d: Value);
begin
  tracker[a][c] := tracker[a][c] + 1;
  if rsp[c][a].valid then
    error "response slot already in use";
  end;
  rsp[c][a].valid := true;
  rsp[c][a].op := op;
  undefine rsp[c][a].data;
  if op != UPGRADE_ACK then
    rsp[c][a].data := d;
  end;
end;

procedure ClearMshr(a: Addr);
begin
  undefine mshr[a];
  mshr[a].state := MS_IDLE;
end;

procedure ChainPush(a: Addr; c: Core; op: ReqOp);
begin
  chain[a].entry[chain[a].count].core := c;
  chain[a].entry[chain[a].count].op := op;
  chain[a].count := chain[a].count + 1;
end;

procedure ChainPushSystem(a: Addr; op: ReqOp);
begin
  undefine chain[a].entry[chain[a].count].core;
  chain[a].entry[chain[a].count].op := op;
  chain[a].count := chain[a].count + 1;
end;

-- A new value of line a: every copy but the writer's becomes OLD.
procedure Overwrite(a: Addr);
begin
  for d: Core do
    if !isundefined(l1[d][a].data) then
      l1[d][a].data := OLD;
    end;
    if !isundefined(rsp[d][a].data) then
      rsp[d][a].data := OLD;
    end;
    for i: 0..SRSP_CREDITS-1 do
      if i < srsp[d].count then
        if srsp[d].entry[i].addr = a & !isundefined(srsp[d].entry[i].data) then
          srsp[d].entry[i].data := OLD;
        end;
      end;
    end;
  end;
  if way.state = WAY_VALID & way.line = a then
    way.data := OLD;
  end;
  if !isundefined(mshr[a].data) then
    mshr[a].data := OLD;
  end;
  if victim[a].valid then
    victim[a].data := OLD;
  end;
  if wtab[a].valid then
    wtab[a].data := OLD;
  end;
  mem[a] := OLD;
end;

-- Silent E to M with a new value.
procedure Store(c: Core; a: Addr);
begin
  Overwrite(a);
  l1[c][a].state := L1_M;
  l1[c][a].data := LATEST;
end;

-- A write at the bank: an AMO or an I/O write into the tags, the line
-- dirty and held by no L1.
procedure WriteWay(a: Addr);
begin
  Overwrite(a);
  way.data := LATEST;
  way.dirty := true;
end;

procedure IoDone();
begin
  if !ioBusy then
    error "I/O completion without a transaction";
  end;
  ioBusy := false;
end;

procedure MaintDone(a: Addr; op: ReqOp);
begin
  if !maintBusy then
    error "maintenance completion without an operation";
  end;
  assert MemoryCurrent(a) "maintenance leaves memory stale";
  if op = MAINT_INVAL then
    assert forall d: Core do !Valid(l1[d][a].state) end
      "invalidate by address leaves an L1 copy";
  end;
  maintBusy := false;
end;

-- The way's line moves to a victim entry, which back-invalidates every
-- holder and writes memory if the line is dirty.
procedure EvictWay();
var b: Addr;
begin
  b := way.line;
  if victim[b].valid then
    error "second victim entry for one line";
  end;
  victim[b].valid := true;
  victim[b].data := way.data;
  victim[b].dirty := way.dirty;
  for d: Core do
    if way.holder[d] != H_NONE then
      victim[b].snoop[d] := SN_PEND;
    else
      victim[b].snoop[d] := SN_NONE;
    end;
  end;
  undefine way;
  way.state := WAY_EMPTY;
end;

-- The way is taken when it is empty or holds a line with no active MSHR.
function WayFree(): boolean;
begin
  return way.state = WAY_EMPTY
         | (way.state = WAY_VALID & mshr[way.line].state = MS_IDLE);
end;

-- A full-line write reads nothing. Its data is written at install.
procedure LineBufferReady(a: Addr);
begin
  if mshr[a].op = IO_WRITE_FULL then
    undefine mshr[a].data;
    undefine mshr[a].dirty;
    mshr[a].state := MS_FILL;
  else
    mshr[a].state := MS_AR;
  end;
end;

procedure TakeWay(a: Addr);
begin
  if way.state = WAY_VALID then
    EvictWay();
  end;
  undefine way;
  way.state := WAY_RESERVED;
  way.line := a;

  if victim[a].valid then
    mshr[a].state := MS_VIC;
  else
    LineBufferReady(a);
  end;
end;

procedure StartMiss(a: Addr; op: ReqOp);
begin
  undefine mshr[a];
  mshr[a].state := MS_WAY;
  mshr[a].op := op;
  mshr[a].installed := false;
  for d: Core do
    mshr[a].role[d] := RQ_NONE;
  end;
  -- grants to L1s fix the directory state at the first grant or install
  if op = READ_SHARED | op = READ_UNIQUE then
    mshr[a].closed := false;
  else
    mshr[a].closed := true;
    for d: Core do
      mshr[a].holder[d] := H_NONE;
    end;
  end;

  -- victim chosen in the first pass
  if WayFree() then
    TakeWay(a);
  end;
end;

procedure StartSnoop(a: Addr; op: ReqOp; s: SnpOp);
begin
  undefine mshr[a];
  mshr[a].state := MS_SNOOP;
  mshr[a].op := op;
  mshr[a].installed := true;
  mshr[a].snpOp := s;
  for d: Core do
    mshr[a].role[d] := RQ_NONE;
    mshr[a].snoop[d] := SN_NONE;
  end;
end;

-- Work of a core request once no snoop is outstanding.
procedure FinishCore(c: Core; a: Addr; op: ReqOp);
begin
  switch op
  case READ_SHARED:
    Grant(c, a, DATA_SHARED, way.data);
    way.holder[c] := H_SHARER;
  case READ_UNIQUE:
    Grant(c, a, DATA_UNIQUE, way.data);
    way.holder[c] := H_OWNER;
  case CLEAN_UNIQUE:
    Grant(c, a, UPGRADE_ACK, way.data);
    way.holder[c] := H_OWNER;
  case AMO:
    assert way.data = LATEST "AMO reads a stale value";
    WriteWay(a);
    -- AmoResult
    if l1[c][a].state != L1_AI_W then
      error "AMO done while its requester holds the line";
    end;
    l1[c][a].state := L1_I;
  else
    error "core work for an I/O or maintenance operation";
  end;
end;

-- Work of an I/O or maintenance operation once no snoop is outstanding.
-- A clean of a dirty line returns false and goes on to write memory.
function FinishSystem(a: Addr; op: ReqOp): boolean;
begin
  switch op
  case IO_READ:
    assert way.data = LATEST "I/O read returns a stale value";
    IoDone();
  case IO_WRITE_PART:
    assert way.data = LATEST "partial write merges into a stale line";
    WriteWay(a);
    IoDone();
  case IO_WRITE_FULL:
    WriteWay(a);
    IoDone();
  case MAINT_CLEAN:
    if way.dirty then
      return false;
    end;
    MaintDone(a, op);
  else
    error "system work for a core request";
  end;
  return true;
end;

-- A ReadShared or I/O read of the line waits in its chain.
function ReaderWaits(a: Addr): boolean;
begin
  return exists i: ChainIndex do
    i < chain[a].count
    & (chain[a].entry[i].op = READ_SHARED | chain[a].entry[i].op = IO_READ)
  end;
end;

-- BANK DIRECTORY DECISION
procedure DispatchCore(c: Core; a: Addr; opIn: ReqOp);
var op: ReqOp;
    others: boolean;
    otherOwner: boolean;
begin
  op := opIn;

  if !Resident(a) then
    -- miss, a CleanUnique becomes a ReadUnique
    if op = CLEAN_UNIQUE then
      op := READ_UNIQUE;
    end;
    StartMiss(a, op);
    mshr[a].role[c] := RQ_WAIT;
    return;
  end;

  if op = CLEAN_UNIQUE & way.holder[c] != H_SHARER then
    op := READ_UNIQUE;
  end;
  if way.holder[c] != H_NONE
     & !(op = CLEAN_UNIQUE | (op = AMO & way.holder[c] = H_SHARER)) then
    error "request from a core the directory lists as holder";
  end;

  others := false;
  otherOwner := false;
  for d: Core do
    if d != c & way.holder[d] != H_NONE then
      others := true;
      if way.holder[d] = H_OWNER then
        otherOwner := true;
      end;
    end;
  end;

  if op = AMO then
    -- every holder goes, the requester included
    if !others & way.holder[c] = H_NONE then
      FinishCore(c, a, op);
    else
      StartSnoop(a, op, SNP_INVALIDATE);
      for d: Core do
        if way.holder[d] != H_NONE then
          mshr[a].snoop[d] := SN_PEND;
        end;
      end;
      mshr[a].role[c] := RQ_WAIT;
    end;

  elsif !others & op = READ_SHARED & ReaderWaits(a) then
    -- a reader waits behind, so this one becomes a sharer
    Grant(c, a, DATA_SHARED, way.data);
    way.holder[c] := H_SHARER;

  elsif !others then
    -- no snoop needed
    if op = READ_SHARED | op = READ_UNIQUE then
      Grant(c, a, DATA_UNIQUE, way.data);
    else
      Grant(c, a, UPGRADE_ACK, way.data);
    end;
    way.holder[c] := H_OWNER;

  elsif op = READ_SHARED & !otherOwner then
    Grant(c, a, DATA_SHARED, way.data);
    way.holder[c] := H_SHARER;

  else
    -- snoop the holders from an MSHR
    if op = READ_SHARED then
      StartSnoop(a, op, SNP_SHARED);
    else
      StartSnoop(a, op, SNP_INVALIDATE);
    end;
    for d: Core do
      if d != c & way.holder[d] != H_NONE then
        mshr[a].snoop[d] := SN_PEND;
      end;
    end;
    mshr[a].role[c] := RQ_WAIT;
  end;
end;

-- I/O and maintenance requests have no L1 of their own.
procedure DispatchSystem(a: Addr; op: ReqOp);
var owned: boolean;
    held: boolean;
begin
  if !Resident(a) then
    if MaintOp(op) then
      if victim[a].valid then
        undefine mshr[a];
        mshr[a].state := MS_DRAIN;
        mshr[a].op := op;
      else
        MaintDone(a, op);
      end;
    else
      StartMiss(a, op);
    end;
    return;
  end;

  if op = MAINT_INVAL then
    EvictWay();
    undefine mshr[a];
    mshr[a].state := MS_DRAIN;
    mshr[a].op := op;
    return;
  end;

  owned := exists d: Core do way.holder[d] = H_OWNER end;
  held := exists d: Core do way.holder[d] != H_NONE end;

  if op = IO_READ | op = MAINT_CLEAN then
    -- only an owner can have newer data
    if owned then
      StartSnoop(a, op, SNP_SHARED);
      for d: Core do
        if way.holder[d] = H_OWNER then
          mshr[a].snoop[d] := SN_PEND;
        end;
      end;
      return;
    end;
  elsif held then
    StartSnoop(a, op, SNP_INVALIDATE);
    for d: Core do
      if way.holder[d] != H_NONE then
        mshr[a].snoop[d] := SN_PEND;
      end;
    end;
    return;
  end;

  if !FinishSystem(a, op) then
    undefine mshr[a];
    mshr[a].state := MS_CLEAN;
    mshr[a].op := op;
  end;
end;

procedure Dispatch(a: Addr; e: ChainEntry);
begin
  if CoreOp(e.op) then
    DispatchCore(e.core, a, e.op);
  else
    DispatchSystem(a, e.op);
  end;
end;

-- Merging stops at the first grant or at install, whichever comes first.
-- A fill with more than one requester grants DataShared to all of them.
procedure CloseMerge(a: Addr);
var n: 0..CORES;
begin
  n := 0;
  for d: Core do
    if mshr[a].role[d] = RQ_WAIT then
      n := n + 1;
    end;
  end;
  mshr[a].closed := true;
  mshr[a].shared := n > 1;
  for d: Core do
    if mshr[a].role[d] = RQ_WAIT then
      if n > 1 then
        mshr[a].holder[d] := H_SHARER;
      else
        mshr[a].holder[d] := H_OWNER;
      end;
    else
      mshr[a].holder[d] := H_NONE;
    end;
  end;
end;

-- The next waiter of the chain replays through the directory once the
-- line has no active MSHR.
procedure Wake(a: Addr);
var e: ChainEntry;
begin
  while mshr[a].state = MS_IDLE & chain[a].count > 0 do
    e := chain[a].entry[0];
    for i: ChainIndex do
      if i < chain[a].count - 1 then
        chain[a].entry[i] := chain[a].entry[i + 1];
      end;
    end;
    chain[a].count := chain[a].count - 1;
    undefine chain[a].entry[chain[a].count];
    Dispatch(a, e);
  end;
end;

procedure Retire(a: Addr);
begin
  ClearMshr(a);
  Wake(a);
end;

procedure TryRetireFill(a: Addr);
var waiting: boolean;
begin
  waiting := false;
  for d: Core do
    if mshr[a].role[d] = RQ_WAIT then
      waiting := true;
    end;
  end;
  if mshr[a].installed & !waiting then
    Retire(a);
  end;
end;

procedure CompleteHit(a: Addr);
begin
  if exists d: Core do mshr[a].snoop[d] != SN_NONE end then
    return;
  end;
  if CoreOp(mshr[a].op) then
    for d: Core do
      if mshr[a].role[d] = RQ_WAIT then
        FinishCore(d, a, mshr[a].op);
      end;
    end;
  elsif !FinishSystem(a, mshr[a].op) then
    mshr[a].state := MS_CLEAN;
    return;
  end;
  Retire(a);
end;

-- SRSP MATCHING
-- Writebacks, evicts and snoop responses look up MSHRs and victim entries
-- first, and the tags only when neither matches.
procedure WriteBackOrEvict(c: Core; a: Addr; isWb: boolean; d: Value);
begin
  if mshr[a].state = MS_SNOOP & Pending(mshr[a].snoop[c]) then
    if isWb then
      way.data := d;
      way.dirty := true;
    end;
    way.holder[c] := H_NONE;
    if mshr[a].snoop[c] = SN_PEND then
      mshr[a].snoop[c] := SN_PEND_DONE;
    else
      mshr[a].snoop[c] := SN_SENT_DONE;
    end;

  elsif mshr[a].state = MS_FILL & !mshr[a].installed then
    if !mshr[a].closed | mshr[a].holder[c] = H_NONE then
      error "writeback or evict meets a fill without a grant to that core";
    end;
    if isWb & mshr[a].holder[c] != H_OWNER then
      error "writeback from a sharer";
    end;
    if isWb then
      mshr[a].data := d;
      mshr[a].dirty := true;
    end;
    mshr[a].holder[c] := H_NONE;

  elsif victim[a].valid & Pending(victim[a].snoop[c]) then
    if isWb then
      victim[a].data := d;
      victim[a].dirty := true;
    end;
    if victim[a].snoop[c] = SN_PEND then
      victim[a].snoop[c] := SN_PEND_DONE;
    else
      victim[a].snoop[c] := SN_SENT_DONE;
    end;

  elsif Resident(a) & way.holder[c] != H_NONE then
    if isWb & way.holder[c] != H_OWNER then
      error "writeback from a sharer";
    end;
    if isWb then
      way.data := d;
      way.dirty := true;
    end;
    way.holder[c] := H_NONE;

  else
    error "writeback or evict matches no holder";
  end;

  -- WbAck
  if l1[c][a].state != L1_WB_W then
    error "WriteBack or Evict from a core not waiting for WbAck";
  end;
  l1[c][a].state := L1_I;
end;

procedure SnoopResponse(c: Core; a: Addr; op: SrspOp; d: Value);
var withData: boolean;
begin
  withData := op = RESP_I_DATA | op = RESP_S_DATA;

  if mshr[a].state = MS_SNOOP & mshr[a].snoop[c] = SN_SENT then
    if withData then
      way.data := d;
      way.dirty := true;
    end;
    if op = RESP_S | op = RESP_S_DATA then
      if mshr[a].snpOp != SNP_SHARED then
        error "shared response to SnpInvalidate";
      end;
      way.holder[c] := H_SHARER;
    else
      way.holder[c] := H_NONE;
    end;
    mshr[a].snoop[c] := SN_NONE;

  elsif mshr[a].state = MS_SNOOP & mshr[a].snoop[c] = SN_SENT_DONE then
    if op != RESP_I then
      error "snoop answered twice with a copy";
    end;
    mshr[a].snoop[c] := SN_NONE;

  elsif victim[a].valid & victim[a].snoop[c] = SN_SENT then
    if op = RESP_S | op = RESP_S_DATA then
      error "shared response to a back-invalidation";
    end;
    if withData then
      victim[a].data := d;
      victim[a].dirty := true;
    end;
    victim[a].snoop[c] := SN_NONE;

  elsif victim[a].valid & victim[a].snoop[c] = SN_SENT_DONE then
    if op != RESP_I then
      error "back-invalidation answered twice with a copy";
    end;
    victim[a].snoop[c] := SN_NONE;

  else
    error "snoop response matches no snoop";
  end;

  if mshr[a].state = MS_SNOOP then
    CompleteHit(a);
  end;
end;

-- A request merges onto a ReadShared miss that has not granted yet,
-- otherwise it waits in the line's chain in arrival order.
procedure CoreRequest(c: Core; a: Addr; op: ReqOp);
begin
  if mshr[a].state != MS_IDLE | chain[a].count > 0 then
    if op = READ_SHARED & mshr[a].op = READ_SHARED & Missing(a)
       & !mshr[a].closed then
      mshr[a].role[c] := RQ_WAIT;
    else
      ChainPush(a, c, op);
    end;
  else
    DispatchCore(c, a, op);
  end;
end;

procedure SystemRequest(a: Addr; op: ReqOp);
begin
  if mshr[a].state != MS_IDLE | chain[a].count > 0 then
    ChainPushSystem(a, op);
  else
    DispatchSystem(a, op);
  end;
end;

-- L1 SNOOPS
-- Answered at once, whatever the core has outstanding.
procedure L1Snoop(c: Core; a: Addr; op: SnpOp);
begin
  switch l1[c][a].state
  case L1_M:
    if op = SNP_SHARED then
      SrspPush(c, RESP_S_DATA, a, l1[c][a].data);
      l1[c][a].state := L1_S;
    else
      SrspPush(c, RESP_I_DATA, a, l1[c][a].data);
      l1[c][a].state := L1_I;
      undefine l1[c][a].data;
    end;
  case L1_E:
    if op = SNP_SHARED then
      SrspPushNoData(c, RESP_S, a);
      l1[c][a].state := L1_S;
    else
      SrspPushNoData(c, RESP_I, a);
      l1[c][a].state := L1_I;
      undefine l1[c][a].data;
    end;
  case L1_S:
    if op = SNP_SHARED then
      error "SnpShared to a sharer";
    end;
    SrspPushNoData(c, RESP_I, a);
    l1[c][a].state := L1_I;
    undefine l1[c][a].data;
  case L1_SM_W:
    if op = SNP_SHARED then
      error "SnpShared to an upgrading sharer";
    end;
    SrspPushNoData(c, RESP_I, a);
    l1[c][a].state := L1_IM_W;
    undefine l1[c][a].data;
  case L1_AS_W:
    if op = SNP_SHARED then
      error "SnpShared to a sharer with an AMO outstanding";
    end;
    SrspPushNoData(c, RESP_I, a);
    l1[c][a].state := L1_AI_W;
    undefine l1[c][a].data;
  case L1_I, L1_IS_D, L1_IM_D, L1_IM_W, L1_WB_W, L1_AI_W:
    SrspPushNoData(c, RESP_I, a);
  else
    error "snoop in an unexpected state";
  end;
end;

-- START
startstate
begin
  for c: Core do
    for a: Addr do
      l1[c][a].state := L1_I;
      undefine l1[c][a].data;
      rsp[c][a].valid := false;
      undefine rsp[c][a].op;
      undefine rsp[c][a].data;
      tracker[a][c] := 0;
    end;
    srsp[c].count := 0;
    undefine srsp[c].entry;
  end;

  ioBusy := false;
  maintBusy := false;

  undefine way;
  way.state := WAY_EMPTY;

  for a: Addr do
    ClearMshr(a);
    chain[a].count := 0;
    undefine chain[a].entry;
    undefine victim[a];
    victim[a].valid := false;
    mem[a] := LATEST;
    wtab[a].valid := false;
    undefine wtab[a].data;
  end;
end;

-- L1 REQUESTS
ruleset c: Core; a: Addr do

  rule "L1 ReadShared"
    l1[c][a].state = L1_I
    & MayStart(c)
  ==>
  begin
    l1[c][a].state := L1_IS_D;
    CoreRequest(c, a, READ_SHARED);
  end;

  rule "L1 ReadUnique"
    l1[c][a].state = L1_I
    & MayStart(c)
  ==>
  begin
    l1[c][a].state := L1_IM_D;
    CoreRequest(c, a, READ_UNIQUE);
  end;

  rule "L1 CleanUnique"
    l1[c][a].state = L1_S
    & MayStart(c)
  ==>
  begin
    l1[c][a].state := L1_SM_W;
    CoreRequest(c, a, CLEAN_UNIQUE);
  end;

  -- An L1 that owns the line runs its atomics itself.
  rule "L1 AMO"
    (l1[c][a].state = L1_I | l1[c][a].state = L1_S)
    & MayStart(c)
  ==>
  begin
    if l1[c][a].state = L1_S then
      l1[c][a].state := L1_AS_W;
    else
      l1[c][a].state := L1_AI_W;
    end;
    CoreRequest(c, a, AMO);
  end;

  rule "L1 store"
    l1[c][a].state = L1_E
  ==>
  begin
    Store(c, a);
  end;

  rule "L1 Evict"
    (l1[c][a].state = L1_S | l1[c][a].state = L1_E) & SrspRoom(c) & MayStart(c)
  ==>
  begin
    SrspPushNoData(c, EVICT, a);
    l1[c][a].state := L1_WB_W;
    undefine l1[c][a].data;
  end;

  rule "L1 WriteBack"
    l1[c][a].state = L1_M & SrspRoom(c) & MayStart(c)
  ==>
  begin
    SrspPush(c, WRITE_BACK, a, l1[c][a].data);
    l1[c][a].state := L1_WB_W;
    undefine l1[c][a].data;
  end;

end;

-- L1 RESPONSES
ruleset c: Core; a: Addr do

  rule "L1 response"
    rsp[c][a].valid
  ==>
  var op: RspOp;
      d: Value;
  begin
    op := rsp[c][a].op;
    if op != UPGRADE_ACK then
      d := rsp[c][a].data;
    end;
    rsp[c][a].valid := false;
    undefine rsp[c][a].op;
    undefine rsp[c][a].data;
    L1Receive(c, a, op, d);
  end;

end;

-- I/O PORT AND MAINTENANCE
-- Each has one operation outstanding, which reaches the bank as it is
-- issued and completes when the bank has done it.
ruleset a: Addr do

  rule "I/O read"
    IO_PORT & !ioBusy & Active() < ACTIVE
  ==>
  begin
    ioBusy := true;
    SystemRequest(a, IO_READ);
  end;

  rule "I/O full-line write"
    IO_PORT & !ioBusy & Active() < ACTIVE
  ==>
  begin
    ioBusy := true;
    SystemRequest(a, IO_WRITE_FULL);
  end;

  rule "I/O partial write"
    IO_PORT & !ioBusy & Active() < ACTIVE
  ==>
  begin
    ioBusy := true;
    SystemRequest(a, IO_WRITE_PART);
  end;

  rule "clean by address"
    MAINTENANCE & !maintBusy & Active() < ACTIVE
  ==>
  begin
    maintBusy := true;
    SystemRequest(a, MAINT_CLEAN);
  end;

  rule "invalidate by address"
    MAINTENANCE & !maintBusy & Active() < ACTIVE
  ==>
  begin
    maintBusy := true;
    SystemRequest(a, MAINT_INVAL);
  end;

end;

-- MISS PATH
ruleset a: Addr do

  rule "miss takes way"
    mshr[a].state = MS_WAY & WayFree()
  ==>
  begin
    TakeWay(a);
  end;

  -- The write table holds the read of a line whose write has no B yet.
  rule "miss reads memory"
    mshr[a].state = MS_AR & !wtab[a].valid
  ==>
  begin
    mshr[a].data := mem[a];
    mshr[a].dirty := false;
    mshr[a].state := MS_FILL;
  end;

  rule "memory write response"
    wtab[a].valid
  ==>
  begin
    mem[a] := wtab[a].data;
    wtab[a].valid := false;
    undefine wtab[a].data;
  end;

  rule "fill install"
    mshr[a].state = MS_FILL & !mshr[a].installed
  ==>
  var op: ReqOp;
  begin
    op := mshr[a].op;
    if !mshr[a].closed then
      CloseMerge(a);
    end;
    if way.state != WAY_RESERVED | way.line != a then
      error "install without a reserved way";
    end;
    way.state := WAY_VALID;
    if op != IO_WRITE_FULL then
      way.data := mshr[a].data;
      way.dirty := mshr[a].dirty;
    end;
    way.holder := mshr[a].holder;
    mshr[a].installed := true;
    undefine mshr[a].holder;

    -- operations done at the bank run on the installed line
    if op = AMO then
      for d: Core do
        if mshr[a].role[d] = RQ_WAIT then
          FinishCore(d, a, op);
          mshr[a].role[d] := RQ_NONE;
        end;
      end;
    elsif !CoreOp(op) then
      if !FinishSystem(a, op) then
        error "miss left unfinished at install";
      end;
    end;
    TryRetireFill(a);
  end;

  -- A dirty victim hands its data to a miss of the same line, so nothing
  -- is written. A clean one leaves memory current.
  rule "victim retire"
    victim[a].valid
    & forall d: Core do victim[a].snoop[d] = SN_NONE end
    & (mshr[a].state = MS_VIC | !victim[a].dirty | !wtab[a].valid)
  ==>
  begin
    if mshr[a].state = MS_VIC then
      if mshr[a].op = IO_WRITE_FULL then
        LineBufferReady(a);
      elsif victim[a].dirty then
        mshr[a].data := victim[a].data;
        mshr[a].dirty := true;
        mshr[a].state := MS_FILL;
      else
        LineBufferReady(a);
      end;
    elsif victim[a].dirty then
      wtab[a].valid := true;
      wtab[a].data := victim[a].data;
    end;
    undefine victim[a];
    victim[a].valid := false;

    if mshr[a].state = MS_DRAIN then
      MaintDone(a, mshr[a].op);
      Retire(a);
    end;
  end;

  rule "clean writes memory"
    mshr[a].state = MS_CLEAN & !wtab[a].valid
  ==>
  begin
    assert way.data = LATEST "clean writes a stale line";
    wtab[a].valid := true;
    wtab[a].data := way.data;
    way.dirty := false;
    MaintDone(a, MAINT_CLEAN);
    Retire(a);
  end;

end;

ruleset c: Core; a: Addr do

  rule "fill grant"
    mshr[a].state = MS_FILL & mshr[a].role[c] = RQ_WAIT
    & (mshr[a].op = READ_SHARED | mshr[a].op = READ_UNIQUE)
  ==>
  begin
    if !mshr[a].closed then
      CloseMerge(a);
    end;
    if mshr[a].shared then
      Grant(c, a, DATA_SHARED, mshr[a].data);
    else
      Grant(c, a, DATA_UNIQUE, mshr[a].data);
    end;
    mshr[a].role[c] := RQ_NONE;
    TryRetireFill(a);
  end;

end;

-- SNOOP ENGINE
-- A snoop to a core is held while that core has a grant of the line in
-- flight. The L1 answers it as it is sent.
ruleset c: Core; a: Addr do

  rule "snoop from MSHR"
    mshr[a].state = MS_SNOOP
    & (mshr[a].snoop[c] = SN_PEND | mshr[a].snoop[c] = SN_PEND_DONE)
    & tracker[a][c] = 0 & SrspRoom(c)
  ==>
  begin
    L1Snoop(c, a, mshr[a].snpOp);
    if mshr[a].snoop[c] = SN_PEND then
      mshr[a].snoop[c] := SN_SENT;
    else
      mshr[a].snoop[c] := SN_SENT_DONE;
    end;
  end;

  rule "snoop from victim"
    victim[a].valid
    & (victim[a].snoop[c] = SN_PEND | victim[a].snoop[c] = SN_PEND_DONE)
    & tracker[a][c] = 0 & SrspRoom(c)
  ==>
  begin
    L1Snoop(c, a, SNP_INVALIDATE);
    if victim[a].snoop[c] = SN_PEND then
      victim[a].snoop[c] := SN_SENT;
    else
      victim[a].snoop[c] := SN_SENT_DONE;
    end;
  end;

end;

-- SRSP
-- SRSP is one FIFO per core, so a WriteBack sent before a snoop response
-- always reaches the bank first. The head of the FIFO is the core's
-- writeback slot, which is always taken without an MSHR.
ruleset c: Core do

  rule "bank takes SRSP"
    srsp[c].count > 0
  ==>
  var m: SrspMsg;
  begin
    m := srsp[c].entry[0];
    for i: 0..SRSP_CREDITS-1 do
      if i < SRSP_CREDITS - 1 then
        srsp[c].entry[i] := srsp[c].entry[i + 1];
      end;
    end;
    srsp[c].count := srsp[c].count - 1;
    undefine srsp[c].entry[srsp[c].count];

    switch m.op
    case WRITE_BACK:
      WriteBackOrEvict(c, m.addr, true, m.data);
    case EVICT:
      WriteBackOrEvict(c, m.addr, false, OLD);
    case RESP_I, RESP_S:
      SnoopResponse(c, m.addr, m.op, OLD);
    case RESP_I_DATA, RESP_S_DATA:
      SnoopResponse(c, m.addr, m.op, m.data);
    end;
  end;

end;

-- INVARIANTS
invariant "single writer or multiple readers"
  forall a: Addr do
    forall c: Core do
      (l1[c][a].state = L1_E | l1[c][a].state = L1_M)
      ->
      forall d: Core do
        d != c -> !Valid(l1[d][a].state)
      end
    end
  end;

invariant "every copy holds the latest write"
  forall a: Addr do
    forall c: Core do
      Valid(l1[c][a].state) -> l1[c][a].data = LATEST
    end
  end;

-- Directory state as seen by core c for line a: tags, else an MSHR not yet
-- installed, else a victim entry still back-invalidating c.
function Listed(c: Core; a: Addr; owner: boolean): boolean;
var h: Holder;
begin
  if Resident(a) then
    h := way.holder[c];
  elsif mshr[a].state = MS_FILL & !mshr[a].installed & mshr[a].closed then
    h := mshr[a].holder[c];
  elsif victim[a].valid & Pending(victim[a].snoop[c]) then
    return true;
  else
    return false;
  end;
  if owner then
    return h = H_OWNER;
  else
    -- an owner in S has a SnpShared or an UpgradeAck outstanding
    return h = H_SHARER
           | (h = H_OWNER & mshr[a].state = MS_SNOOP
              & mshr[a].snoop[c] = SN_SENT)
           | (h = H_OWNER & rsp[c][a].valid & rsp[c][a].op = UPGRADE_ACK);
  end;
end;

invariant "inclusion with a matching directory entry"
  forall a: Addr do
    forall c: Core do
      ((l1[c][a].state = L1_E | l1[c][a].state = L1_M) -> Listed(c, a, true))
      &
      ((l1[c][a].state = L1_S | l1[c][a].state = L1_SM_W
        | l1[c][a].state = L1_AS_W) -> Listed(c, a, false))
    end
  end;

invariant "directory has at most one owner and no sharers beside it"
  way.state = WAY_VALID
  ->
  forall c: Core do
    way.holder[c] = H_OWNER
    ->
    forall d: Core do
      d != c -> way.holder[d] = H_NONE
    end
  end;

-- LIVENESS
ruleset c: Core; a: Addr do
  liveness "every request completes" Stable(l1[c][a].state);
end;

liveness "every I/O transaction completes" !ioBusy;

liveness "every maintenance operation completes" !maintBusy;

ruleset a: Addr do
  liveness "every line drains" mshr[a].state = MS_IDLE & chain[a].count = 0
                               & !victim[a].valid;
end;
