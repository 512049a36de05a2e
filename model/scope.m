-- ============================================================================
-- scope.m
-- Scope protocol, message-level model
-- ============================================================================

-- ===========================================================================
-- Sizes
-- ===========================================================================

const
  ClusterCount : 2;
  WaveCount    : 2;
  AddrCount    : 2;
  StepCount    : 3;
  MshrCount    : 2;
  WcbCount     : 2;
  DirectCount  : 2;
  QueueDepth   : 3;
  WbbDepth     : 2;

  AddrX        : 0;
  AddrF        : 1;

-- ===========================================================================
-- Types
-- ===========================================================================

type
  Cluster  : 0..ClusterCount-1;
  Wave     : 0..WaveCount-1;
  Addr     : 0..AddrCount-1;
  Value    : 0..1;
  Gen      : 0..1;
  Step     : 0..StepCount;
  MshrId   : 0..MshrCount-1;
  WcbId    : 0..WcbCount-1;
  DirectId : 0..DirectCount-1;
  Index    : 0..1;
  Count    : 0..4;
  AckCount : 0..AddrCount;

  Scope    : enum { Workgroup, Agent, System };
  MemType  : enum { AgentCoherent, SystemCoherent, Uncached };
  Scenario : enum { MessagePass, TwoWave, AtomicRelease, HostFlag, StoreLoad };
  OpKind   : enum { OpNone, OpLoad, OpStore, OpAtomic, OpAtomicPosted, OpFence, OpWaitPeer };
  Phase    : enum { Issue, Drain, Barrier, Access, AwaitData, AcqSend, AcqAck, AcqFlip };
  WcbState : enum { WcbFree, WcbOpen, WcbSent };
  TrkKind  : enum { TrkFill, TrkFillAtomic, TrkMemRead, TrkMemAtomic };

  -- request, response and acknowledgement kinds share one message type
  MsgKind  : enum { ReqRead, ReqMemRead, ReqWcbWrite, ReqDirectWrite,
                    ReqAtomicL2, ReqAtomicMem, ReqSysAcquire, ReqBarrier,
                    RspRead, RspAtomic,
                    AckWcb, AckDirect, AckSysAcquire, AckBarrier };

  Op : record
    kind  : OpKind;
    addr  : Addr;
    scope : Scope;
    acq   : boolean;
    rel   : boolean;
  end;

  Msg : record
    kind  : MsgKind;
    index : Index;
    value : Value;
  end;

  Queue : record
    count : 0..QueueDepth;
    entry : array [0..QueueDepth-1] of Msg;
  end;

  L1Line : record
    valid : boolean;
    gen   : Gen;
    value : Value;
  end;

  Mshr : record
    busy      : boolean;
    addr      : Addr;
    gen       : Gen;
    noInstall : boolean;
    waiter    : array [Wave] of boolean;
  end;

  WcbEntry : record
    state  : WcbState;
    addr   : Addr;
    writer : array [Wave] of boolean;
  end;

  Direct : record
    busy   : boolean;
    atomic : boolean;
    posted : boolean;
    wave   : Wave;
    addr   : Addr;
  end;

  WaveState : record
    pc       : Step;
    phase    : Phase;
    acks     : AckCount;
    writes   : Count;
    loads    : Count;
    sawFlag  : boolean;
    required : array [Addr] of Value;
  end;

  L1 : record
    gen     : Gen;
    sweep   : boolean;
    line    : array [Addr] of L1Line;
    mshr    : array [MshrId] of Mshr;
    wcb     : array [WcbId] of WcbEntry;
    direct  : array [DirectId] of Direct;
    wave    : array [Wave] of WaveState;
    request : array [Addr] of Queue;
    data    : array [Addr] of Queue;
    ack     : array [Addr] of Queue;
  end;

  L2Line : record
    valid : boolean;
    dirty : boolean;
    gen   : Gen;
    value : Value;
  end;

  Tracker : record
    busy      : boolean;
    kind      : TrkKind;
    gen       : Gen;
    performed : boolean;
    value     : Value;
    cluster   : Cluster;
    index     : Index;
  end;

  -- one address per slice, so requests to X and F are ordered separately
  Slice : record
    sysGen   : Gen;
    sweep    : boolean;
    line     : L2Line;
    tracker  : Tracker;
    wbbCount : 0..WbbDepth;
    wbb      : array [0..WbbDepth-1] of Value;
  end;

-- ===========================================================================
-- State
-- ===========================================================================

var
  scenario : Scenario;
  runScope : Scope;
  memType  : MemType;
  cluster  : array [Cluster] of L1;
  slice    : array [Addr] of Slice;
  memory   : array [Addr] of Value;
  hostPc   : 0..2;

-- ===========================================================================
-- Programs
-- ===========================================================================

procedure SetOp(var op : Op; kind : OpKind; addr : Addr; scope : Scope;
                acq : boolean; rel : boolean);
begin
  op.kind  := kind;
  op.addr  := addr;
  op.scope := scope;
  op.acq   := acq;
  op.rel   := rel;
end;

function Program(c : Cluster; w : Wave; pc : Step) : Op;
var op : Op;
begin
  SetOp(op, OpNone, AddrX, Workgroup, false, false);
  switch scenario

  case MessagePass:
    if c = 0 & w = 0 then
      if pc = 0 then SetOp(op, OpStore, AddrX, runScope, false, false); endif;
      if pc = 1 then SetOp(op, OpFence, AddrX, runScope, false, true);  endif;
      if pc = 2 then SetOp(op, OpStore, AddrF, runScope, false, false); endif;
    endif;

  case TwoWave:
    if c = 0 & w = 0 then
      if pc = 0 then SetOp(op, OpStore, AddrX, Workgroup, false, false); endif;
      if pc = 1 then SetOp(op, OpFence, AddrX, Workgroup, false, true);  endif;
    endif;
    if c = 0 & w = 1 then
      if pc = 0 then SetOp(op, OpWaitPeer, AddrX, Workgroup, false, false); endif;
      if pc = 1 then SetOp(op, OpFence, AddrX, Workgroup, true, false);     endif;
      if pc = 2 then SetOp(op, OpStore, AddrF, runScope, false, true);      endif;
    endif;

  case AtomicRelease:
    if c = 0 & w = 0 then
      if pc = 0 then SetOp(op, OpAtomicPosted, AddrX, runScope, false, false); endif;
      if pc = 1 then SetOp(op, OpStore, AddrF, runScope, false, true);   endif;
    endif;

  case HostFlag:
    if c = 0 & w = 0 then
      if pc = 0 then SetOp(op, OpFence, AddrX, System, true, false); endif;
      if pc = 1 then SetOp(op, OpLoad, AddrX, Agent, false, false);  endif;
    endif;

  case StoreLoad:
    if c = 0 & w = 0 then
      if pc = 0 then SetOp(op, OpStore, AddrX, Agent, false, false);  endif;
      if pc = 1 then SetOp(op, OpLoad, AddrX, Agent, false, false);   endif;
      if pc = 2 then SetOp(op, OpAtomic, AddrX, Agent, false, false); endif;
    endif;
    if c = 0 & w = 1 then
      if pc = 0 then SetOp(op, OpLoad, AddrX, Agent, false, false); endif;
    endif;
    if c = 1 & w = 0 then
      if pc = 0 then SetOp(op, OpLoad, AddrX, Agent, false, false); endif;
    endif;
  endswitch;

  -- reader cluster of the message-passing patterns
  if scenario != StoreLoad & c = 1 then
    if w = 0 then
      if scenario = AtomicRelease then
        if pc = 0 then SetOp(op, OpLoad, AddrF, runScope, true, false); endif;
        if pc = 1 then SetOp(op, OpLoad, AddrX, Agent, false, false);   endif;
      else
        if pc = 0 then SetOp(op, OpLoad, AddrF, runScope, false, false); endif;
        if pc = 1 then SetOp(op, OpFence, AddrX, runScope, true, false); endif;
        if pc = 2 then SetOp(op, OpLoad, AddrX, Agent, false, false);    endif;
      endif;
    endif;
    if w = 1 then
      if pc = 0 then SetOp(op, OpLoad, AddrX, Agent, false, false); endif;
    endif;
  endif;

  return op;
end;

function CurrentOp(c : Cluster; w : Wave) : Op;
begin
  return Program(c, w, cluster[c].wave[w].pc);
end;

function KindAt(c : Cluster; w : Wave) : OpKind;
var op : Op;
begin
  op := CurrentOp(c, w);
  return op.kind;
end;

function ScopeAt(c : Cluster; w : Wave) : Scope;
var op : Op;
begin
  op := CurrentOp(c, w);
  return op.scope;
end;

-- ===========================================================================
-- Channels
-- ===========================================================================

function HasRoom(q : Queue; n : Count) : boolean;
begin
  return q.count + n <= QueueDepth;
end;

procedure Push(var q : Queue; kind : MsgKind; index : Index; value : Value);
begin
  q.entry[q.count].kind  := kind;
  q.entry[q.count].index := index;
  if kind = RspRead | kind = RspAtomic then
    q.entry[q.count].value := value;
  endif;
  q.count := q.count + 1;
end;

procedure Pop(var q : Queue);
begin
  for i : 0..QueueDepth-2 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    else
      undefine q.entry[i];
    endif;
  endfor;
  undefine q.entry[QueueDepth - 1];
  q.count := q.count - 1;
end;

-- ===========================================================================
-- Cluster helpers
-- ===========================================================================

function L1Hit(c : Cluster; a : Addr) : boolean;
begin
  return cluster[c].line[a].valid & cluster[c].line[a].gen = cluster[c].gen;
end;

function OpenEntry(c : Cluster; a : Addr) : boolean;
begin
  return exists e : WcbId do
    cluster[c].wcb[e].state = WcbOpen & cluster[c].wcb[e].addr = a
  endexists;
end;

function FreeWcb(c : Cluster) : boolean;
begin
  return exists e : WcbId do cluster[c].wcb[e].state = WcbFree endexists;
end;

function FreeMshr(c : Cluster) : boolean;
begin
  return exists m : MshrId do !cluster[c].mshr[m].busy endexists;
end;

function FreeDirect(c : Cluster) : boolean;
begin
  return exists d : DirectId do !cluster[c].direct[d].busy endexists;
end;

-- a no-install MSHR takes no further merges
function Mergeable(c : Cluster; m : MshrId; a : Addr) : boolean;
begin
  return cluster[c].mshr[m].busy & cluster[c].mshr[m].addr = a &
         cluster[c].mshr[m].gen = cluster[c].gen & !cluster[c].mshr[m].noInstall;
end;

function MergeTarget(c : Cluster; a : Addr) : boolean;
begin
  return exists m : MshrId do Mergeable(c, m, a) endexists;
end;

function OlderMshr(c : Cluster) : boolean;
begin
  return exists m : MshrId do
    cluster[c].mshr[m].busy & cluster[c].mshr[m].gen != cluster[c].gen
  endexists;
end;

function DirectLoad(op : Op) : boolean;
begin
  return op.acq | memType = Uncached | (memType = SystemCoherent & op.scope = System);
end;

function MemoryRead(op : Op) : boolean;
begin
  return memType = Uncached | (memType = SystemCoherent & op.scope = System);
end;

procedure SendWcb(c : Cluster; e : WcbId);
begin
  cluster[c].wcb[e].state := WcbSent;
  Push(cluster[c].request[cluster[c].wcb[e].addr], ReqWcbWrite, e, 0);
end;

-- a load miss, an uncached store or an atomic sends the line's open entry first
procedure SendWcbFor(c : Cluster; a : Addr);
begin
  for e : WcbId do
    if cluster[c].wcb[e].state = WcbOpen & cluster[c].wcb[e].addr = a then
      SendWcb(c, e);
    endif;
  endfor;
end;

procedure MarkNoInstall(c : Cluster; a : Addr);
begin
  for m : MshrId do
    if cluster[c].mshr[m].busy & cluster[c].mshr[m].addr = a then
      cluster[c].mshr[m].noInstall := true;
    endif;
  endfor;
end;

function DrainDone(c : Cluster; w : Wave) : boolean;
begin
  return forall v : Wave do
    cluster[c].wave[v].writes = 0 & cluster[c].wave[v].loads = 0
  endforall;
end;

procedure SendToSlices(c : Cluster; w : Wave; kind : MsgKind);
begin
  for a : Addr do
    Push(cluster[c].request[a], kind, w, 0);
  endfor;
  cluster[c].wave[w].acks := 0;
end;

function RequestRoom(c : Cluster) : boolean;
begin
  return forall a : Addr do HasRoom(cluster[c].request[a], 2) endforall;
end;

-- ===========================================================================
-- Wavefront steps
-- ===========================================================================

procedure Complete(c : Cluster; w : Wave);
var op : Op;
begin
  op := CurrentOp(c, w);
  if op.acq & op.scope != Workgroup & cluster[c].wave[w].sawFlag then
    cluster[c].wave[w].required[AddrX] := 1;
  endif;
  cluster[c].wave[w].pc    := cluster[c].wave[w].pc + 1;
  cluster[c].wave[w].phase := Issue;
  undefine cluster[c].wave[w].acks;
end;

procedure FlipL1(c : Cluster);
begin
  cluster[c].gen   := 1 - cluster[c].gen;
  cluster[c].sweep := true;
end;

procedure AfterAccess(c : Cluster; w : Wave);
var op : Op;
begin
  op := CurrentOp(c, w);
  if op.acq & op.scope = System then
    cluster[c].wave[w].phase := AcqSend;
  elsif op.acq & op.scope = Agent then
    cluster[c].wave[w].phase := AcqFlip;
  else
    Complete(c, w);
  endif;
end;

procedure LoadDone(c : Cluster; w : Wave; a : Addr; v : Value);
begin
  assert v >= cluster[c].wave[w].required[a] "stale read";
  if a = AddrF & v = 1 then
    cluster[c].wave[w].sawFlag := true;
  endif;
  AfterAccess(c, w);
end;

procedure DoLoad(c : Cluster; w : Wave; op : Op);
var a : Addr;
var placed : boolean;
begin
  a := op.addr;
  if !DirectLoad(op) & L1Hit(c, a) then
    LoadDone(c, w, a, cluster[c].line[a].value);
    return;
  endif;

  cluster[c].wave[w].loads := cluster[c].wave[w].loads + 1;
  cluster[c].wave[w].phase := AwaitData;

  -- merge
  if !DirectLoad(op) & MergeTarget(c, a) then
    for m : MshrId do
      if Mergeable(c, m, a) then
        cluster[c].mshr[m].waiter[w] := true;
      endif;
    endfor;
    return;
  endif;

  -- allocate
  SendWcbFor(c, a);
  placed := false;
  for m : MshrId do
    if !placed & !cluster[c].mshr[m].busy then
      placed := true;
      cluster[c].mshr[m].busy      := true;
      cluster[c].mshr[m].addr      := a;
      cluster[c].mshr[m].gen       := cluster[c].gen;
      cluster[c].mshr[m].noInstall := DirectLoad(op);
      for v : Wave do
        cluster[c].mshr[m].waiter[v] := (v = w);
      endfor;
      if MemoryRead(op) then
        Push(cluster[c].request[a], ReqMemRead, m, 0);
      else
        Push(cluster[c].request[a], ReqRead, m, 0);
      endif;
    endif;
  endfor;
end;

procedure DoStore(c : Cluster; w : Wave; op : Op);
var a : Addr;
var placed : boolean;
begin
  a := op.addr;
  cluster[c].wave[w].required[a] := 1;
  MarkNoInstall(c, a);
  placed := false;

  if memType = Uncached then
    SendWcbFor(c, a);
    for d : DirectId do
      if !placed & !cluster[c].direct[d].busy then
        placed := true;
        cluster[c].direct[d].busy   := true;
        cluster[c].direct[d].atomic := false;
        cluster[c].direct[d].posted := true;
        cluster[c].direct[d].wave   := w;
        cluster[c].direct[d].addr   := a;
        Push(cluster[c].request[a], ReqDirectWrite, d, 0);
      endif;
    endfor;
    cluster[c].wave[w].writes := cluster[c].wave[w].writes + 1;
    AfterAccess(c, w);
    return;
  endif;

  if L1Hit(c, a) then
    cluster[c].line[a].value := 1;
  endif;

  -- combine or allocate
  for e : WcbId do
    if !placed & cluster[c].wcb[e].state = WcbOpen & cluster[c].wcb[e].addr = a then
      placed := true;
      if !cluster[c].wcb[e].writer[w] then
        cluster[c].wcb[e].writer[w] := true;
        cluster[c].wave[w].writes   := cluster[c].wave[w].writes + 1;
      endif;
    endif;
  endfor;
  for e : WcbId do
    if !placed & cluster[c].wcb[e].state = WcbFree then
      placed := true;
      cluster[c].wcb[e].state := WcbOpen;
      cluster[c].wcb[e].addr  := a;
      for v : Wave do
        cluster[c].wcb[e].writer[v] := (v = w);
      endfor;
      cluster[c].wave[w].writes := cluster[c].wave[w].writes + 1;
    endif;
  endfor;
  AfterAccess(c, w);
end;

procedure DoAtomic(c : Cluster; w : Wave; op : Op);
var a : Addr;
var placed : boolean;
begin
  a := op.addr;
  SendWcbFor(c, a);
  MarkNoInstall(c, a);
  cluster[c].line[a].valid := false;
  undefine cluster[c].line[a].gen;
  undefine cluster[c].line[a].value;
  placed := false;
  for d : DirectId do
    if !placed & !cluster[c].direct[d].busy then
      placed := true;
      cluster[c].direct[d].busy   := true;
      cluster[c].direct[d].atomic := true;
      cluster[c].direct[d].posted := (op.kind = OpAtomicPosted);
      cluster[c].direct[d].wave   := w;
      cluster[c].direct[d].addr   := a;
      if memType = AgentCoherent then
        Push(cluster[c].request[a], ReqAtomicL2, d, 0);
      else
        Push(cluster[c].request[a], ReqAtomicMem, d, 0);
      endif;
    endif;
  endfor;
  cluster[c].wave[w].writes := cluster[c].wave[w].writes + 1;
  if op.kind = OpAtomicPosted then
    AfterAccess(c, w);
  else
    cluster[c].wave[w].phase := AwaitData;
  endif;
end;

procedure DoAccess(c : Cluster; w : Wave);
var op : Op;
begin
  op := CurrentOp(c, w);
  switch op.kind
  case OpLoad:   DoLoad(c, w, op);
  case OpStore:  DoStore(c, w, op);
  case OpAtomic, OpAtomicPosted: DoAtomic(c, w, op);
  case OpFence:  AfterAccess(c, w);
  else error "access without an operation";
  endswitch;
end;

procedure StartRelease(c : Cluster; w : Wave);
begin
  for e : WcbId do
    if cluster[c].wcb[e].state = WcbOpen then
      SendWcb(c, e);
    endif;
  endfor;
  cluster[c].wave[w].phase := Drain;
end;

-- ===========================================================================
-- Slice helpers
-- ===========================================================================

function L2Hit(a : Addr) : boolean;
begin
  return slice[a].line.valid &
         (memType != SystemCoherent | slice[a].line.gen = slice[a].sysGen);
end;

procedure InvalidateL2(a : Addr);
begin
  slice[a].line.valid := false;
  undefine slice[a].line.dirty;
  undefine slice[a].line.gen;
  undefine slice[a].line.value;
end;

procedure PushWbb(a : Addr; v : Value);
begin
  slice[a].wbb[slice[a].wbbCount] := v;
  slice[a].wbbCount := slice[a].wbbCount + 1;
end;

procedure Allocate(a : Addr; kind : TrkKind; c : Cluster; index : Index);
begin
  slice[a].tracker.busy      := true;
  slice[a].tracker.kind      := kind;
  slice[a].tracker.gen       := slice[a].sysGen;
  slice[a].tracker.performed := false;
  slice[a].tracker.cluster   := c;
  slice[a].tracker.index     := index;
end;

procedure FreeTracker(a : Addr);
begin
  slice[a].tracker.busy := false;
  undefine slice[a].tracker.kind;
  undefine slice[a].tracker.gen;
  undefine slice[a].tracker.performed;
  undefine slice[a].tracker.value;
  undefine slice[a].tracker.cluster;
  undefine slice[a].tracker.index;
end;

-- a miss waits for a live tracker and for the line's writes still in the WBB
function MissReady(a : Addr) : boolean;
begin
  return !slice[a].tracker.busy & slice[a].wbbCount = 0;
end;

function HeadReady(c : Cluster; a : Addr) : boolean;
var m : Msg;
begin
  if cluster[c].request[a].count = 0 then
    return false;
  endif;
  m := cluster[c].request[a].entry[0];
  switch m.kind
  case ReqRead:
    return !slice[a].tracker.busy & (L2Hit(a) | slice[a].wbbCount = 0) &
           HasRoom(cluster[c].data[a], 1);
  case ReqMemRead, ReqAtomicMem:
    return MissReady(a);
  case ReqAtomicL2:
    return !slice[a].tracker.busy & (slice[a].line.valid | slice[a].wbbCount = 0) &
           HasRoom(cluster[c].data[a], 1);
  case ReqWcbWrite, ReqDirectWrite:
    return !slice[a].tracker.busy & slice[a].wbbCount < WbbDepth &
           HasRoom(cluster[c].ack[a], 1);
  case ReqSysAcquire:
    return !slice[a].sweep &
           !(slice[a].tracker.busy & slice[a].tracker.gen != slice[a].sysGen) &
           HasRoom(cluster[c].ack[a], 1);
  case ReqBarrier:
    return slice[a].wbbCount = 0 &
           !(slice[a].tracker.busy & slice[a].tracker.kind = TrkMemAtomic) &
           HasRoom(cluster[c].ack[a], 1);
  else
    error "slice received a message it does not expect";
  endswitch;
  return false;
end;

procedure ServeHead(c : Cluster; a : Addr);
var m : Msg;
var old : Value;
begin
  m := cluster[c].request[a].entry[0];
  Pop(cluster[c].request[a]);
  switch m.kind
  case ReqRead:
    if L2Hit(a) then
      Push(cluster[c].data[a], RspRead, m.index, slice[a].line.value);
    else
      Allocate(a, TrkFill, c, m.index);
    endif;

  case ReqMemRead:
    Allocate(a, TrkMemRead, c, m.index);

  case ReqAtomicMem:
    -- system-coherent lines are never dirty, so the copy is dropped
    if slice[a].line.valid then
      InvalidateL2(a);
    endif;
    Allocate(a, TrkMemAtomic, c, m.index);

  case ReqAtomicL2:
    if slice[a].line.valid then
      old := slice[a].line.value;
      slice[a].line.value := 1;
      slice[a].line.dirty := true;
      Push(cluster[c].data[a], RspAtomic, m.index, old);
    else
      Allocate(a, TrkFillAtomic, c, m.index);
    endif;

  case ReqWcbWrite, ReqDirectWrite:
    if memType = AgentCoherent then
      slice[a].line.valid := true;
      slice[a].line.dirty := true;
      slice[a].line.gen   := slice[a].sysGen;
      slice[a].line.value := 1;
    else
      if memType = SystemCoherent & L2Hit(a) then
        slice[a].line.value := 1;
      endif;
      PushWbb(a, 1);
    endif;
    if m.kind = ReqWcbWrite then
      Push(cluster[c].ack[a], AckWcb, m.index, 0);
    else
      Push(cluster[c].ack[a], AckDirect, m.index, 0);
    endif;

  case ReqSysAcquire:
    slice[a].sysGen := 1 - slice[a].sysGen;
    slice[a].sweep  := true;
    Push(cluster[c].ack[a], AckSysAcquire, m.index, 0);

  case ReqBarrier:
    Push(cluster[c].ack[a], AckBarrier, m.index, 0);
  endswitch;
end;

-- ===========================================================================
-- Start state
-- ===========================================================================

procedure Reset();
begin
  for c : Cluster do
    cluster[c].gen   := 0;
    cluster[c].sweep := false;
    for a : Addr do
      cluster[c].line[a].valid := false;
      undefine cluster[c].line[a].gen;
      undefine cluster[c].line[a].value;
      cluster[c].request[a].count := 0;
      undefine cluster[c].request[a].entry;
      cluster[c].data[a].count := 0;
      undefine cluster[c].data[a].entry;
      cluster[c].ack[a].count := 0;
      undefine cluster[c].ack[a].entry;
    endfor;
    for m : MshrId do
      undefine cluster[c].mshr[m];
      cluster[c].mshr[m].busy := false;
    endfor;
    for e : WcbId do
      undefine cluster[c].wcb[e];
      cluster[c].wcb[e].state := WcbFree;
    endfor;
    for d : DirectId do
      undefine cluster[c].direct[d];
      cluster[c].direct[d].busy := false;
    endfor;
    for w : Wave do
      cluster[c].wave[w].pc      := 0;
      cluster[c].wave[w].phase   := Issue;
      undefine cluster[c].wave[w].acks;
      cluster[c].wave[w].writes  := 0;
      cluster[c].wave[w].loads   := 0;
      cluster[c].wave[w].sawFlag := false;
      for a : Addr do
        cluster[c].wave[w].required[a] := 0;
      endfor;
    endfor;
  endfor;

  for a : Addr do
    slice[a].sysGen := 0;
    slice[a].sweep  := false;
    InvalidateL2(a);
    FreeTracker(a);
    slice[a].wbbCount := 0;
    undefine slice[a].wbb;
    memory[a] := 0;
  endfor;
  hostPc := 0;
end;

ruleset s : Scenario; scope : Scope; mt : MemType do
  startstate "start"
    if s = HostFlag then
      scenario := s;
      runScope := System;
      memType  := SystemCoherent;
    elsif s = StoreLoad then
      scenario := s;
      runScope := Agent;
      memType  := mt;
    else
      scenario := s;
      runScope := scope;
      memType  := mt;
    endif;
    Reset();
  endstartstate;
endruleset;

-- ===========================================================================
-- Wavefront rules
-- ===========================================================================

ruleset c : Cluster; w : Wave do

  rule "issue"
    cluster[c].wave[w].phase = Issue & KindAt(c, w) != OpNone &
    RequestRoom(c) & FreeWcb(c) & FreeMshr(c) & FreeDirect(c) &
    (KindAt(c, w) != OpWaitPeer | KindAt(c, 1 - w) = OpNone)
  ==>
  var op : Op;
  begin
    op := CurrentOp(c, w);
    if op.kind = OpWaitPeer then
      Complete(c, w);
    elsif op.rel & op.scope != Workgroup then
      StartRelease(c, w);
    else
      DoAccess(c, w);
    endif;
  endrule;

  rule "drain done"
    cluster[c].wave[w].phase = Drain & DrainDone(c, w) & RequestRoom(c)
  ==>
  begin
    if ScopeAt(c, w) = System then
      SendToSlices(c, w, ReqBarrier);
      cluster[c].wave[w].phase := Barrier;
    else
      cluster[c].wave[w].phase := Access;
    endif;
  endrule;

  rule "access"
    cluster[c].wave[w].phase = Access &
    RequestRoom(c) & FreeWcb(c) & FreeMshr(c) & FreeDirect(c)
  ==>
  begin
    DoAccess(c, w);
  endrule;

  rule "acquire send"
    cluster[c].wave[w].phase = AcqSend & RequestRoom(c)
  ==>
  begin
    SendToSlices(c, w, ReqSysAcquire);
    cluster[c].wave[w].phase := AcqAck;
  endrule;

  -- a flip waits for the sweep and for every older-generation MSHR to retire
  rule "acquire flip"
    cluster[c].wave[w].phase = AcqFlip & !cluster[c].sweep & !OlderMshr(c)
  ==>
  begin
    FlipL1(c);
    Complete(c, w);
  endrule;

endruleset;

-- ===========================================================================
-- Cluster rules
-- ===========================================================================

ruleset c : Cluster do

  rule "l1 sweep"
    cluster[c].sweep
  ==>
  begin
    for a : Addr do
      if cluster[c].line[a].valid & cluster[c].line[a].gen != cluster[c].gen then
        cluster[c].line[a].valid := false;
        undefine cluster[c].line[a].gen;
        undefine cluster[c].line[a].value;
      endif;
    endfor;
    cluster[c].sweep := false;
  endrule;

  -- idle timer, full entry or oldest-entry replacement
  ruleset e : WcbId do
    rule "wcb send"
      cluster[c].wcb[e].state = WcbOpen &
      HasRoom(cluster[c].request[cluster[c].wcb[e].addr], 1)
    ==>
    begin
      SendWcb(c, e);
    endrule;
  endruleset;

  ruleset a : Addr do

    rule "l1 evict"
      cluster[c].line[a].valid
    ==>
    begin
      cluster[c].line[a].valid := false;
      undefine cluster[c].line[a].gen;
      undefine cluster[c].line[a].value;
    endrule;

    rule "receive data"
      cluster[c].data[a].count > 0
    ==>
    var m : Msg;
    var d : DirectId;
    var w : Wave;
    begin
      m := cluster[c].data[a].entry[0];
      Pop(cluster[c].data[a]);
      switch m.kind
      case RspRead:
        if !cluster[c].mshr[m.index].busy | cluster[c].mshr[m.index].addr != a then
          error "read data for an idle MSHR";
        endif;
        for v : Wave do
          if cluster[c].mshr[m.index].waiter[v] then
            if cluster[c].wave[v].phase != AwaitData then
              error "read data for a wavefront that is not waiting";
            endif;
            cluster[c].wave[v].loads := cluster[c].wave[v].loads - 1;
            LoadDone(c, v, a, m.value);
          endif;
        endfor;
        if !cluster[c].mshr[m.index].noInstall &
           cluster[c].mshr[m.index].gen = cluster[c].gen then
          cluster[c].line[a].valid := true;
          cluster[c].line[a].gen   := cluster[c].gen;
          cluster[c].line[a].value := m.value;
        endif;
        undefine cluster[c].mshr[m.index];
        cluster[c].mshr[m.index].busy := false;

      case RspAtomic:
        d := m.index;
        if !cluster[c].direct[d].busy | !cluster[c].direct[d].atomic |
           cluster[c].direct[d].addr != a then
          error "atomic result for an idle slot";
        endif;
        w := cluster[c].direct[d].wave;
        cluster[c].wave[w].writes := cluster[c].wave[w].writes - 1;
        if cluster[c].direct[d].posted then
          undefine cluster[c].direct[d];
          cluster[c].direct[d].busy := false;
        else
          if cluster[c].wave[w].phase != AwaitData then
            error "atomic result for a wavefront that is not waiting";
          endif;
          undefine cluster[c].direct[d];
          cluster[c].direct[d].busy := false;
          LoadDone(c, w, a, m.value);
        endif;
      else
        error "data channel carried a message it does not expect";
      endswitch;
    endrule;

    rule "receive ack"
      cluster[c].ack[a].count > 0
    ==>
    var m : Msg;
    var w : Wave;
    begin
      m := cluster[c].ack[a].entry[0];
      Pop(cluster[c].ack[a]);
      switch m.kind
      case AckWcb:
        if cluster[c].wcb[m.index].state != WcbSent | cluster[c].wcb[m.index].addr != a then
          error "acknowledgement for a WCB entry that was not sent";
        endif;
        for v : Wave do
          if cluster[c].wcb[m.index].writer[v] then
            cluster[c].wave[v].writes := cluster[c].wave[v].writes - 1;
          endif;
        endfor;
        undefine cluster[c].wcb[m.index];
        cluster[c].wcb[m.index].state := WcbFree;

      case AckDirect:
        if !cluster[c].direct[m.index].busy | cluster[c].direct[m.index].atomic then
          error "acknowledgement for an idle store slot";
        endif;
        w := cluster[c].direct[m.index].wave;
        cluster[c].wave[w].writes := cluster[c].wave[w].writes - 1;
        undefine cluster[c].direct[m.index];
        cluster[c].direct[m.index].busy := false;

      case AckSysAcquire:
        w := m.index;
        if cluster[c].wave[w].phase != AcqAck then
          error "system acquire acknowledgement not expected";
        endif;
        cluster[c].wave[w].acks := cluster[c].wave[w].acks + 1;
        if cluster[c].wave[w].acks = AddrCount then
          cluster[c].wave[w].phase := AcqFlip;
        endif;

      case AckBarrier:
        w := m.index;
        if cluster[c].wave[w].phase != Barrier then
          error "barrier acknowledgement not expected";
        endif;
        cluster[c].wave[w].acks := cluster[c].wave[w].acks + 1;
        if cluster[c].wave[w].acks = AddrCount then
          undefine cluster[c].wave[w].acks;
          cluster[c].wave[w].phase := Access;
        endif;
      else
        error "acknowledgement channel carried a message it does not expect";
      endswitch;
    endrule;

    rule "slice request"
      HeadReady(c, a)
    ==>
    begin
      ServeHead(c, a);
    endrule;

  endruleset;
endruleset;

-- ===========================================================================
-- Slice and memory rules
-- ===========================================================================

ruleset a : Addr do

  rule "memory read"
    slice[a].tracker.busy & slice[a].tracker.kind != TrkMemAtomic &
    !slice[a].tracker.performed
  ==>
  begin
    slice[a].tracker.performed := true;
    slice[a].tracker.value     := memory[a];
  endrule;

  rule "fill"
    slice[a].tracker.busy & slice[a].tracker.kind != TrkMemAtomic &
    slice[a].tracker.performed &
    HasRoom(cluster[slice[a].tracker.cluster].data[a], 1)
  ==>
  var c : Cluster;
  var v : Value;
  begin
    c := slice[a].tracker.cluster;
    v := slice[a].tracker.value;

    -- an older-generation fill serves its requester but installs nothing
    if slice[a].tracker.kind != TrkMemRead & slice[a].tracker.gen = slice[a].sysGen then
      slice[a].line.valid := true;
      slice[a].line.dirty := false;
      slice[a].line.gen   := slice[a].tracker.gen;
      slice[a].line.value := v;
    endif;

    if slice[a].tracker.kind = TrkFillAtomic then
      slice[a].line.valid := true;
      slice[a].line.gen   := slice[a].sysGen;
      slice[a].line.value := 1;
      slice[a].line.dirty := true;
      Push(cluster[c].data[a], RspAtomic, slice[a].tracker.index, v);
    else
      Push(cluster[c].data[a], RspRead, slice[a].tracker.index, v);
    endif;
    FreeTracker(a);
  endrule;

  rule "memory atomic"
    slice[a].tracker.busy & slice[a].tracker.kind = TrkMemAtomic &
    HasRoom(cluster[slice[a].tracker.cluster].data[a], 1)
  ==>
  begin
    Push(cluster[slice[a].tracker.cluster].data[a], RspAtomic,
         slice[a].tracker.index, memory[a]);
    memory[a] := 1;
    FreeTracker(a);
  endrule;

  -- writes to one line keep their order
  rule "memory write"
    slice[a].wbbCount > 0
  ==>
  begin
    memory[a] := slice[a].wbb[0];
    for i : 0..WbbDepth-2 do
      if i + 1 < slice[a].wbbCount then
        slice[a].wbb[i] := slice[a].wbb[i + 1];
      else
        undefine slice[a].wbb[i];
      endif;
    endfor;
    undefine slice[a].wbb[WbbDepth - 1];
    slice[a].wbbCount := slice[a].wbbCount - 1;
  endrule;

  rule "l2 evict"
    slice[a].line.valid & !slice[a].tracker.busy &
    (!slice[a].line.dirty | slice[a].wbbCount < WbbDepth)
  ==>
  begin
    if slice[a].line.dirty then
      PushWbb(a, slice[a].line.value);
    endif;
    InvalidateL2(a);
  endrule;

  rule "l2 sweep"
    slice[a].sweep
  ==>
  begin
    if memType = SystemCoherent & slice[a].line.valid &
       slice[a].line.gen != slice[a].sysGen then
      InvalidateL2(a);
    endif;
    slice[a].sweep := false;
  endrule;

endruleset;

-- ===========================================================================
-- Host
-- ===========================================================================

rule "host write"
  scenario = HostFlag & hostPc < 2
==>
begin
  if hostPc = 0 then
    memory[AddrX] := 1;
  else
    memory[AddrF] := 1;
  endif;
  hostPc := hostPc + 1;
endrule;

-- ===========================================================================
-- Restart
-- ===========================================================================

-- a finished run starts again, so only a state that is stuck part-way
-- through is reported as a deadlock
function Quiet() : boolean;
begin
  return
    (forall c : Cluster do forall w : Wave do
       KindAt(c, w) = OpNone endforall endforall) &
    (forall c : Cluster do forall a : Addr do
       cluster[c].request[a].count = 0 & cluster[c].data[a].count = 0 &
       cluster[c].ack[a].count = 0 endforall endforall) &
    (forall c : Cluster do forall e : WcbId do
       cluster[c].wcb[e].state = WcbFree endforall endforall) &
    (forall a : Addr do
       !slice[a].tracker.busy & slice[a].wbbCount = 0 endforall) &
    (scenario != HostFlag | hostPc = 2);
end;

rule "restart"
  Quiet()
==>
begin
  Reset();
endrule;

-- ===========================================================================
-- Invariants
-- ===========================================================================

function WriteItems(c : Cluster; w : Wave) : 0..8;
var n : 0..8;
begin
  n := 0;
  for e : WcbId do
    if cluster[c].wcb[e].state != WcbFree then
      if cluster[c].wcb[e].writer[w] then n := n + 1; endif;
    endif;
  endfor;
  for d : DirectId do
    if cluster[c].direct[d].busy then
      if cluster[c].direct[d].wave = w then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function LoadItems(c : Cluster; w : Wave) : 0..8;
var n : 0..8;
begin
  n := 0;
  for m : MshrId do
    if cluster[c].mshr[m].busy then
      if cluster[c].mshr[m].waiter[w] then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function AtomicItems(c : Cluster; w : Wave) : 0..8;
var n : 0..8;
begin
  n := 0;
  for d : DirectId do
    if cluster[c].direct[d].busy then
      if cluster[c].direct[d].wave = w & !cluster[c].direct[d].posted then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- messages in flight that name one item of cluster c
function InFlight(c : Cluster; a : Addr; request : MsgKind; request2 : MsgKind;
                  response : MsgKind; index : Index) : 0..8;
var n : 0..8;
begin
  n := 0;
  for i : 0..QueueDepth-1 do
    if i < cluster[c].request[a].count then
      if (cluster[c].request[a].entry[i].kind = request |
          cluster[c].request[a].entry[i].kind = request2) &
         cluster[c].request[a].entry[i].index = index then n := n + 1; endif;
    endif;
    if i < cluster[c].data[a].count then
      if cluster[c].data[a].entry[i].kind = response &
         cluster[c].data[a].entry[i].index = index then n := n + 1; endif;
    endif;
    if i < cluster[c].ack[a].count then
      if cluster[c].ack[a].entry[i].kind = response &
         cluster[c].ack[a].entry[i].index = index then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function HeldBySlice(c : Cluster; a : Addr; direct : boolean; index : Index) : 0..1;
begin
  if slice[a].tracker.busy then
    if slice[a].tracker.cluster = c & slice[a].tracker.index = index &
       direct = (slice[a].tracker.kind = TrkFillAtomic |
                 slice[a].tracker.kind = TrkMemAtomic) then
      return 1;
    endif;
  endif;
  return 0;
end;

invariant "write counter counts WCB entries, uncached stores and atomics"
  forall c : Cluster do forall w : Wave do
    cluster[c].wave[w].writes = WriteItems(c, w)
  endforall endforall;

invariant "load counter counts merged loads"
  forall c : Cluster do forall w : Wave do
    cluster[c].wave[w].loads = LoadItems(c, w)
  endforall endforall;

invariant "a waiting wavefront waits on exactly one load or returning atomic"
  forall c : Cluster do forall w : Wave do
    cluster[c].wave[w].phase = AwaitData ->
      LoadItems(c, w) + AtomicItems(c, w) = 1
  endforall endforall;

invariant "a wavefront that is not waiting has no load outstanding"
  forall c : Cluster do forall w : Wave do
    cluster[c].wave[w].phase != AwaitData ->
      LoadItems(c, w) = 0 & AtomicItems(c, w) = 0
  endforall endforall;

invariant "a busy MSHR has a waiter"
  forall c : Cluster do forall m : MshrId do
    cluster[c].mshr[m].busy ->
      exists w : Wave do cluster[c].mshr[m].waiter[w] endexists
  endforall endforall;

invariant "at most one MSHR per line takes merges"
  forall c : Cluster do forall m : MshrId do forall n : MshrId do
    (m != n & Mergeable(c, m, AddrX) & Mergeable(c, n, AddrX)) = false &
    (m != n & Mergeable(c, m, AddrF) & Mergeable(c, n, AddrF)) = false
  endforall endforall endforall;

invariant "at most one open WCB entry per line"
  forall c : Cluster do forall e : WcbId do forall f : WcbId do
    (e != f & cluster[c].wcb[e].state = WcbOpen & cluster[c].wcb[f].state = WcbOpen) ->
      cluster[c].wcb[e].addr != cluster[c].wcb[f].addr
  endforall endforall endforall;

invariant "every sent WCB entry is in flight exactly once"
  forall c : Cluster do forall e : WcbId do
    cluster[c].wcb[e].state = WcbSent ->
      InFlight(c, cluster[c].wcb[e].addr, ReqWcbWrite, ReqWcbWrite, AckWcb, e) = 1
  endforall endforall;

invariant "every busy MSHR is in flight exactly once"
  forall c : Cluster do forall m : MshrId do
    cluster[c].mshr[m].busy ->
      InFlight(c, cluster[c].mshr[m].addr, ReqRead, ReqMemRead, RspRead, m) +
      HeldBySlice(c, cluster[c].mshr[m].addr, false, m) = 1
  endforall endforall;

invariant "every uncached store and atomic is in flight exactly once"
  forall c : Cluster do forall d : DirectId do
    cluster[c].direct[d].busy ->
      (cluster[c].direct[d].atomic ->
         InFlight(c, cluster[c].direct[d].addr, ReqAtomicL2, ReqAtomicMem, RspAtomic, d) +
         HeldBySlice(c, cluster[c].direct[d].addr, true, d) = 1) &
      (!cluster[c].direct[d].atomic ->
         InFlight(c, cluster[c].direct[d].addr, ReqDirectWrite, ReqDirectWrite, AckDirect, d) = 1)
  endforall endforall;

invariant "an old-generation system-coherent line survives only until the sweep"
  forall a : Addr do
    (memType = SystemCoherent & slice[a].line.valid & !slice[a].sweep) ->
      slice[a].line.gen = slice[a].sysGen
  endforall;

invariant "an old-generation L1 line survives only until the sweep"
  forall c : Cluster do forall a : Addr do
    (cluster[c].line[a].valid & !cluster[c].sweep) ->
      cluster[c].line[a].gen = cluster[c].gen
  endforall endforall;
