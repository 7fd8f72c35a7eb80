-- Cycle model of the L1 access pipeline and its coherence tables, one set

const
  LineCount: 2;
  WayCount: 1;
  MshrCount: 2;
  ReqDepth: 3;
  UpDepth: 2;
  RspDepth: 2;
  OpBudget: 4;                    -- new core requests, shared by the threads
  PeerBudget: 2;                  -- peer reads and ownership requests
  MaintBudget: 2;                 -- maintenance requests
  PrefetchBudget: 1;              -- hardware prefetch candidates taken
  OtherBudget: 1;                 -- misses of other sets
  OrdinaryBudget: 2;              -- core, peer and maintenance events together
  EventBudget: 4;                 -- all of the above together
  PrefetchMinFree: 1;             -- free MSHRs, beyond queued primaries, a prefetch needs
  MaxPrimaries: 7;                -- three entries a thread and one of another set

type
  Thread: scalarset(2);
  Line: scalarset(LineCount);
  Way: 0..WayCount-1;
  MshrId: 0..MshrCount-1;
  Value: 0..1;
  LineState: enum { I, S, E, M };
  CoreOp: enum { Load, Store, LR, SC };
  MaintKind: enum { Inval, Clean, Parity };
  MainKind: enum {
    NoMain, CoreAccess, SnoopLookup, SnoopData, SideForced, FillPass, UpgradePass,
    EvictRead, CleanRead, OwnLookup, MaintLookup, MainPrefetch
  };
  MissClass: enum { DemandMiss, OwnMiss, PrefetchMiss };
  SideKind: enum { NoSide, Drain, SCWrite };
  ThreadState: enum { Ready, Retry, InPipe, ParkedFill, ParkedStore };
  MshrState: enum { Pending, IS_D, IM_D, SM_A };
  MsgKind: enum {
    ReadShared, ReadUnique, CleanUnique, WriteBack, WriteClean,
    SnpShared, SnpUnique, SnpResp, CompAck, Comp, WbAck
  };
  UsState: enum { UsNone, UsShared, UsOwner };
  PeerState: enum { PeerI, PeerS, PeerM };
  HomeBusy: enum { HomeFree, HomeOurs, HomePeer };

  WayRec: record
    tag: Line;
    state: LineState;
    val: Value;
    cleanPending: boolean;
    evicting: boolean;
    reserved: boolean;
    prefetched: boolean;          -- filled by a hardware prefetch that nobody joined
  end;

  Stage: record
    kind: MainKind;
    thread: Thread;
    op: CoreOp;
    unique: boolean;              -- a hardware prefetch asks for ownership
    line: Line;
    way: Way;
    maint: MaintKind;
    mshr: MshrId;
    data: array [Way] of Value;   -- read in S0
    expect: Value;                -- ghost, value a load must return
    hit: boolean;                 -- S1 results from here on
    seen: array [Way] of WayRec;  -- line state as S1 read it, data left out
    hitWay: Way;
    forward: boolean;
    forwardVal: Value;
    yield: boolean;               -- an SC taken on a snooped set, locks nothing
    side: SideKind;               -- side operation issued with this slot
    sideThread: Thread;
    sideWay: Way;
    sideLine: Line;
  end;

  StoreEntry: record
    valid: boolean;
    line: Line;
    val: Value;
    owned: boolean;
    way: Way;
    draining: boolean;
    asked: boolean;               -- an ownership miss is queued or in an MSHR
  end;

  MissEntry: record
    valid: boolean;
    line: Line;
    unique: boolean;
    hasWay: boolean;
    way: Way;
    upgrade: boolean;             -- the line is here in S, send CleanUnique
    aged: boolean;                -- a prefetch queued too long, allocated as ownership
  end;

  ThreadRec: record
    state: ThreadState;
    op: CoreOp;
    line: Line;
    resValid: boolean;
    resLine: Line;
    lrIntact: boolean;            -- ghost
    captureValid: boolean;
    capture: Value;
    captureExpect: Value;         -- ghost
    sb: StoreEntry;
    demand: MissEntry;
    own: MissEntry;
    prefetch: MissEntry;          -- queued hardware prefetch, never a request of the thread
  end;

  MshrRec: record
    valid: boolean;
    line: Line;
    state: MshrState;
    unique: boolean;
    upgradeAfter: boolean;        -- a store joined after ReadShared left
    prefetch: boolean;            -- created by a hardware prefetch pass
    way: Way;
    waiter: array [Thread] of boolean;
    ownWaiter: array [Thread] of boolean;
  end;

  HoldRec: record                  -- fill hold of a line
    active: boolean;
    waiter: array [Thread] of boolean;
    sbWaiter: array [Thread] of boolean;
  end;

  LRHoldRec: record                -- LR hold of a thread
    valid: boolean;
    line: Line;
  end;

  Msg: record
    kind: MsgKind;
    line: Line;
    state: LineState;
    hasData: boolean;
    val: Value;
  end;

  Fifo: record
    count: 0..ReqDepth;
    slot: array [0..ReqDepth-1] of Msg;
  end;

  HomeLine: record
    us: UsState;
    peer: PeerState;
    mem: Value;
    busy: HomeBusy;
    snoopUnique: boolean;
  end;

var
  way: array [Way] of WayRec;
  stage: array [0..2] of Stage;
  thread: array [Thread] of ThreadRec;
  mshr: array [MshrId] of MshrRec;
  hold: array [Line] of HoldRec;
  lrHold: array [Thread] of LRHoldRec;

  wbValid: boolean;               -- write-back buffer
  wbClean: boolean;               -- WC_A, else WB_A
  wbLine: Line;
  wbVal: Value;
  wbHasData: boolean;
  wbTaken: boolean;               -- claimed by an eviction or clean read in flight
  evictPending: array [Way] of boolean;

  scValid: boolean;               -- SC write half, word locked until it issues
  scThread: Thread;
  scWay: Way;
  scLine: Line;
  scVal: Value;

  snpValid: boolean;              -- snoop table
  snpKind: MsgKind;
  snpLine: Line;
  snpIssued: boolean;
  snpData: boolean;               -- dirty hit, data pass owed
  snpHeld: boolean;               -- the lookup found the line held
  snpWay: Way;

  fillValid: boolean;             -- fill line buffer
  fillLine: Line;
  fillState: LineState;
  fillVal: Value;
  fillIssued: boolean;
  compValid: boolean;             -- Comp waiting for its upgrade pass
  compLine: Line;
  compIssued: boolean;

  maintValid: boolean;
  maintKind: MaintKind;
  maintLine: Line;
  maintIssued: boolean;
  cleanWay: Way;
  cleanPendingRead: boolean;

  reqLink: Fifo;
  upLink: Fifo;
  rspLink: Fifo;
  home: array [Line] of HomeLine;
  latest: array [Line] of Value;  -- ghost, last write in coherence order
  late: array [Line] of boolean;  -- ghost, a request joined the line's hardware prefetch
  opsLeft: 0..OpBudget;
  peerLeft: 0..PeerBudget;
  maintLeft: 0..MaintBudget;
  prefetchLeft: 0..PrefetchBudget;
  finished: boolean;              -- toggles once everything has drained

  otherHeld: 0..MshrCount;        -- MSHRs held by misses of other sets
  otherQueued: boolean;           -- a demand miss of another set waits for an MSHR
  otherWaits: boolean;            -- it waits for a write-back buffer of its set
  otherLeft: 0..OtherBudget;
  prefetchQueuedNow: boolean;     -- false again at the end of every cycle
  roomDropSeen: boolean;          -- ghosts, set in one cycle for the covers
  joinedOverRoom: boolean;
  agedOverRoom: boolean;
  coreUpgradeKept: boolean;       -- a queued store or SC upgrade lost its copy this cycle
  prefetchUpgradeKept: boolean;   -- the same for a hardware PREFETCH.W
  scYieldSeen: boolean;           -- an SC yielded to a snoop this cycle
  scUnderHoldSeen: boolean;       -- an SC succeeded with a snoop waiting for the hold
  scHeldPassSeen: boolean;        -- an SC that a hold waits for did not yield to a snoop

-- HELPERS

procedure Push(var f: Fifo; depth: 0..ReqDepth; msg: Msg);
begin
  assert f.count < depth "link overflow";
  f.slot[f.count] := msg;
  f.count := f.count + 1;
end;

procedure Pop(var f: Fifo);
begin
  for i: 0..ReqDepth-2 do
    f.slot[i] := f.slot[i+1];
  endfor;
  undefine f.slot[ReqDepth-1];
  f.count := f.count - 1;
end;

procedure Send(var f: Fifo; depth: 0..ReqDepth; kind: MsgKind; l: Line);
var msg: Msg;
begin
  undefine msg;
  msg.kind := kind;
  msg.line := l;
  msg.hasData := false;
  Push(f, depth, msg);
end;

procedure SendData(var f: Fifo; depth: 0..ReqDepth; kind: MsgKind; l: Line; st: LineState; v: Value);
var msg: Msg;
begin
  undefine msg;
  msg.kind := kind;
  msg.line := l;
  msg.state := st;
  msg.hasData := true;
  msg.val := v;
  Push(f, depth, msg);
end;

procedure SendResp(l: Line; st: LineState);
var msg: Msg;
begin
  undefine msg;
  msg.kind := SnpResp;
  msg.line := l;
  msg.state := st;
  msg.hasData := false;
  Push(upLink, UpDepth, msg);
end;

function Holds(w: Way; l: Line): boolean;
begin
  return way[w].state != I & way[w].tag = l;
end;

function Present(l: Line): boolean;
begin
  return exists w: Way do Holds(w, l) endexists;
end;

function MshrOn(l: Line): boolean;
begin
  return exists m: MshrId do mshr[m].valid & mshr[m].line = l endexists;
end;

function UpgradeOn(l: Line): boolean;
begin
  return exists m: MshrId do mshr[m].valid & mshr[m].line = l & mshr[m].state = SM_A endexists;
end;

function MissQueued(l: Line): boolean;
begin
  return exists t: Thread do
    thread[t].demand.valid & thread[t].demand.line = l |
    thread[t].own.valid & thread[t].own.line = l |
    thread[t].prefetch.valid & thread[t].prefetch.line = l
  endexists;
end;

function PrefetchOn(l: Line): boolean;
begin
  return exists t: Thread do thread[t].prefetch.valid & thread[t].prefetch.line = l endexists |
    exists m: MshrId do mshr[m].valid & mshr[m].prefetch & mshr[m].line = l endexists;
end;

function InBuffer(l: Line): boolean;
begin
  return wbValid & wbLine = l;
end;

function Held(l: Line): boolean;
begin
  return hold[l].active | exists t: Thread do lrHold[t].valid & lrHold[t].line = l endexists;
end;

function SnoopWaits(l: Line): boolean;
begin
  return snpValid & snpLine = l;
end;

function Locked(l: Line): boolean;
begin
  return scValid & scLine = l;
end;

-- A snoop of the set from its transfer to its data pass, waiting for a
-- hold included. The model has one set.
function SnoopBeforeData(): boolean;
begin
  return snpValid & !(snpData & snpIssued);
end;

-- A snoop data pass offered and not yet issued
function DataPassWaits(): boolean;
begin
  return snpValid & snpData & !snpIssued;
end;

-- A hold has the snooped line, and a hold of any line waits for the thread
function SnoopHoldWaitsFor(t: Thread): boolean;
begin
  return snpValid & Held(snpLine) &
    (lrHold[t].valid |
     exists l: Line do hold[l].active & (hold[l].waiter[t] | hold[l].sbWaiter[t]) endexists);
end;

-- Ways read out, removed or downgraded by a pass in S1 or S2.
function WayBusy(w: Way): boolean;
begin
  return exists s: 1..2 do
    (stage[s].kind = EvictRead | stage[s].kind = SnoopData | stage[s].kind = CleanRead) &
      stage[s].way = w |
    (stage[s].kind = SnoopLookup | stage[s].kind = MaintLookup) &
      Holds(w, stage[s].line)
  endexists;
end;

procedure ClearOwned(l: Line);
begin
  for t: Thread do
    if thread[t].sb.valid & thread[t].sb.line = l & thread[t].sb.owned then
      thread[t].sb.owned := false;
      undefine thread[t].sb.way;
    endif;
  endfor;
end;

procedure DropReservation(t: Thread);
begin
  thread[t].resValid := false;
  undefine thread[t].resLine;
  thread[t].lrIntact := false;
end;

procedure ClearReservations(l: Line);
begin
  for t: Thread do
    if thread[t].resValid & thread[t].resLine = l then
      DropReservation(t);
    endif;
  endfor;
end;

procedure EndSnoop();
begin
  snpValid := false;
  snpIssued := false;
  snpData := false;
  snpHeld := false;
  undefine snpKind;
  undefine snpLine;
  undefine snpWay;
end;

procedure Invalidate(w: Way);
begin
  way[w].state := I;
  undefine way[w].tag;
  undefine way[w].val;
  way[w].cleanPending := false;
  way[w].evicting := false;
  way[w].prefetched := false;
end;

procedure EndHold(l: Line);
begin
  undefine hold[l];
  hold[l].active := false;
end;

procedure EndLRHold(t: Thread);
begin
  undefine lrHold[t];
  lrHold[t].valid := false;
end;

procedure CheckHold(l: Line);
begin
  if hold[l].active &
     forall t: Thread do !hold[l].waiter[t] & !hold[l].sbWaiter[t] endforall then
    EndHold(l);
  endif;
end;

procedure Wake(t: Thread);
begin
  assert thread[t].state = ParkedFill | thread[t].state = ParkedStore "wake of a running thread";
  thread[t].state := Retry;
end;

-- A write to line l by thread writer, or by the peer.
procedure Written(l: Line; v: Value; writer: Thread; peer: boolean);
begin
  latest[l] := v;
  for u: Thread do
    if peer | u != writer then
      if thread[u].resValid & thread[u].resLine = l then
        thread[u].lrIntact := false;
      endif;
    endif;
  endfor;
end;

-- An eviction or clean read decided for a way and not yet done. A snoop can
-- take the line meanwhile, yet the read still comes, so no miss takes the way
-- and no MSHR on the way sends before it.
function EvictOwed(w: Way): boolean;
begin
  return evictPending[w] | cleanPendingRead & cleanWay = w |
    exists s: 0..2 do
      (stage[s].kind = EvictRead | stage[s].kind = CleanRead) & stage[s].way = w
    endexists;
end;

-- VICTIM

-- A queued upgrade keeps the way of its line in S until it has an MSHR
function UpgradeQueued(w: Way): boolean;
begin
  return exists t: Thread do
    thread[t].demand.valid & thread[t].demand.upgrade & thread[t].demand.way = w |
    thread[t].own.valid & thread[t].own.upgrade & thread[t].own.way = w |
    thread[t].prefetch.valid & thread[t].prefetch.upgrade & thread[t].prefetch.way = w
  endexists;
end;

-- An invalid way first, else a way that is neither reserved, evicting, under
-- an MSHR or a queued upgrade, nor held. A clean victim is dropped, a dirty
-- one is marked evicting. A way with a read owed is never taken.
procedure FindVictim(var found: boolean; var pick: Way);
begin
  found := false;
  undefine pick;
  for w: Way do
    if !found & way[w].state = I & !way[w].reserved & !EvictOwed(w) then
      found := true;
      pick := w;
    endif;
  endfor;
  for w: Way do
    if !found & way[w].state != I & !way[w].reserved & !way[w].evicting & !EvictOwed(w) &
       !MshrOn(way[w].tag) & !UpgradeQueued(w) & !Held(way[w].tag) & !Locked(way[w].tag) then
      found := true;
      pick := w;
    endif;
  endfor;
end;

procedure TakeVictim(w: Way);
begin
  way[w].reserved := true;
  if way[w].state = M then
    way[w].evicting := true;
    evictPending[w] := true;
    ClearOwned(way[w].tag);
  elsif way[w].state != I then
    ClearOwned(way[w].tag);
    ClearReservations(way[w].tag);
    Invalidate(w);
  endif;
end;

-- The queue never drops a miss it has taken. A queued upgrade whose line in
-- S is removed keeps its way reserved and is sent as ReadUnique, as an MSHR
-- in SM_A goes on as IM_D.
procedure KeepUpgradeWay(w: Way; l: Line);
begin
  for t: Thread do
    if thread[t].demand.valid & thread[t].demand.upgrade & thread[t].demand.line = l then
      thread[t].demand.upgrade := false;
      way[w].reserved := true;
      coreUpgradeKept := true;
    endif;
    if thread[t].own.valid & thread[t].own.upgrade & thread[t].own.line = l then
      thread[t].own.upgrade := false;
      way[w].reserved := true;
      coreUpgradeKept := true;
    endif;
    if thread[t].prefetch.valid & thread[t].prefetch.upgrade & thread[t].prefetch.line = l then
      thread[t].prefetch.upgrade := false;
      way[w].reserved := true;
      prefetchUpgradeKept := true;
    endif;
  endfor;
end;

-- Queue a miss for line l. Returns false when the access must replay.
procedure QueueMiss(var ok: boolean; var entry: MissEntry; l: Line; unique: boolean;
                    upgradeWay: Way; upgrade: boolean);
var found: boolean;
    join: boolean;
    w: Way;
begin
  ok := true;
  join := MshrOn(l) | MissQueued(l) | InBuffer(l);
  if join & PrefetchOn(l) then
    late[l] := true;
  endif;
  undefine entry;
  entry.valid := true;
  entry.line := l;
  entry.unique := unique;
  entry.upgrade := upgrade;
  entry.aged := false;
  entry.hasWay := false;
  if upgrade then
    entry.hasWay := true;
    entry.way := upgradeWay;
  elsif join then
    -- join the older miss, or wait in the queue for the buffer's WbAck
  else
    FindVictim(found, w);
    if !found then
      undefine entry;
      entry.valid := false;
      ok := false;
      return;
    endif;
    TakeVictim(w);
    entry.hasWay := true;
    entry.way := w;
  endif;
end;

-- S2 OF A CORE ACCESS

procedure Replay(t: Thread);
begin
  thread[t].state := Retry;
end;

procedure Complete(t: Thread);
begin
  thread[t].state := Ready;
  undefine thread[t].op;
  undefine thread[t].line;
  thread[t].captureValid := false;
  undefine thread[t].capture;
  undefine thread[t].captureExpect;
  for l: Line do
    if hold[l].active & hold[l].waiter[t] then
      hold[l].waiter[t] := false;
      CheckHold(l);
    endif;
  endfor;
end;

-- A thread has one LR hold. Its next LR replaces it, whatever that LR's
-- outcome, and a line may carry it beside a fill hold.
procedure StartLRHold(t: Thread; l: Line);
begin
  EndLRHold(t);
  if !SnoopWaits(l) then
    lrHold[t].valid := true;
    lrHold[t].line := l;
  endif;
end;

procedure CoreS2(var st: Stage);
var t: Thread;
    l: Line;
    w: Way;
    v: Value;
    ok: boolean;
begin
  t := st.thread;
  l := st.line;
  if st.hit then
    w := st.hitWay;
  endif;

  if st.op = LR then
    EndLRHold(t);
  endif;

  -- An SC that yielded to a snoop of its set replays
  if st.op = SC & st.yield then
    Replay(t);
    return;
  endif;

  -- LR, SC wait for an empty store buffer, and a locked word replays
  if (st.op = LR | st.op = SC) & thread[t].sb.valid then
    thread[t].state := ParkedStore;
    return;
  endif;
  if Locked(l) then
    Replay(t);
    return;
  endif;

  switch st.op
  case Load, LR:
    if st.hit then
      if st.forward then
        v := st.forwardVal;
      else
        v := st.data[w];
      endif;
      assert v = st.expect "load returned a stale value";
      way[w].prefetched := false;
      if st.op = LR then
        thread[t].resValid := true;
        thread[t].resLine := l;
        thread[t].lrIntact := true;
      endif;
      Complete(t);
      if st.op = LR then
        StartLRHold(t, l);
      endif;
    elsif st.op = Load & thread[t].captureValid then
      if st.forward then
        v := st.forwardVal;
      else
        v := thread[t].capture;
      endif;
      assert v = thread[t].captureExpect "captured load returned a stale value";
      Complete(t);
    else
      if thread[t].demand.valid then
        error "second demand miss";
      endif;
      QueueMiss(ok, thread[t].demand, l, false, 0, false);
      if ok then
        thread[t].state := ParkedFill;
      else
        Replay(t);
      endif;
    endif;

  case Store:
    if thread[t].sb.valid then
      if thread[t].sb.line = l & !thread[t].sb.draining then
        thread[t].sb.val := 1 - thread[t].sb.val;
        Complete(t);
      else
        thread[t].state := ParkedStore;
      endif;
      return;
    endif;
    if st.hit & way[w].evicting then
      Replay(t);
      return;
    endif;
    if st.hit then
      way[w].prefetched := false;
    endif;
    undefine thread[t].sb;
    thread[t].sb.valid := true;
    thread[t].sb.line := l;
    thread[t].sb.val := 1 - latest[l];
    thread[t].sb.draining := false;
    thread[t].sb.asked := false;
    thread[t].sb.owned := false;
    if st.hit & (way[w].state = E | way[w].state = M) then
      way[w].state := M;
      thread[t].sb.owned := true;
      thread[t].sb.way := w;
    else
      if st.hit then
        QueueMiss(ok, thread[t].own, l, true, w, !UpgradeOn(l) & !MissQueued(l));
      else
        QueueMiss(ok, thread[t].own, l, true, 0, false);
      endif;
      if !ok then
        undefine thread[t].sb;
        thread[t].sb.valid := false;
        Replay(t);
        return;
      endif;
      thread[t].sb.asked := true;
    endif;
    Complete(t);

  case SC:
    if !thread[t].resValid | thread[t].resLine != l then
      Complete(t);
      EndLRHold(t);
      return;
    endif;
    assert st.hit "reservation on a line that is not here";

    -- A snoop data pass already owed on the line would read it before the
    -- SC's write, so the SC replays as it does on an evicting line.
    if way[w].evicting | snpData & snpLine = l then
      Replay(t);
      return;
    endif;
    if way[w].state = E | way[w].state = M then
      assert thread[t].lrIntact "SC succeeded over another write";
      scUnderHoldSeen := SnoopWaits(l) & Held(l);
      way[w].state := M;
      scValid := true;
      scThread := t;
      scWay := w;
      scLine := l;
      scVal := 1 - st.data[w];
      ClearReservations(l);
      Complete(t);
      EndLRHold(t);
    else
      QueueMiss(ok, thread[t].demand, l, true, w, !UpgradeOn(l) & !MissQueued(l));
      if ok then
        thread[t].state := ParkedFill;
      else
        Replay(t);
      endif;
    endif;
  endswitch;
end;

-- S2 OF THE OTHER PASSES

procedure OwnS2(var st: Stage);
var t: Thread;
    l: Line;
    w: Way;
    ok: boolean;
begin
  t := st.thread;
  if !thread[t].sb.valid | thread[t].sb.owned | thread[t].sb.asked then
    return;
  endif;
  l := thread[t].sb.line;
  if st.hit then
    w := st.hitWay;
  endif;
  if st.hit & !way[w].evicting & (way[w].state = E | way[w].state = M) then
    way[w].state := M;
    thread[t].sb.owned := true;
    thread[t].sb.way := w;
  elsif st.hit & way[w].evicting then
    -- retried after the eviction read
  else
    if st.hit then
      QueueMiss(ok, thread[t].own, l, true, w, !UpgradeOn(l) & !MissQueued(l));
    else
      QueueMiss(ok, thread[t].own, l, true, 0, false);
    endif;
    thread[t].sb.asked := ok;
  endif;
end;

procedure SnoopLookupS2(var st: Stage);
var l: Line;
    w: Way;
    final: LineState;
begin
  l := snpLine;
  snpIssued := false;
  if Held(l) then
    snpHeld := true;
    return;
  endif;
  if snpKind = SnpShared then
    final := S;
  else
    final := I;
  endif;

  if !st.hit then
    if wbValid & wbLine = l & !wbClean & wbHasData then
      SendData(upLink, UpDepth, SnpResp, l, I, wbVal);
      wbHasData := false;
    else
      SendResp(l, I);
    endif;
    EndSnoop();
    return;
  endif;

  w := st.hitWay;
  ClearOwned(l);
  if way[w].state = M then
    snpData := true;
    snpWay := w;
    return;
  endif;

  SendResp(l, final);
  if final = I then
    ClearReservations(l);
    if UpgradeOn(l) then
      for m: MshrId do
        if mshr[m].valid & mshr[m].line = l & mshr[m].state = SM_A then
          mshr[m].state := IM_D;
          mshr[m].way := w;
        endif;
      endfor;
      way[w].reserved := true;
    endif;
    Invalidate(w);
    KeepUpgradeWay(w, l);
  else
    way[w].state := S;
  endif;
  EndSnoop();
end;

procedure SnoopDataS2(var st: Stage);
var l: Line;
    w: Way;
begin
  l := snpLine;
  w := st.way;

  -- The line can have moved to the write-back buffer since the lookup.
  if !Holds(w, l) then
    assert wbValid & wbLine = l & !wbClean & wbHasData "snoop data pass lost its line";
    SendData(upLink, UpDepth, SnpResp, l, I, wbVal);
    wbHasData := false;
    EndSnoop();
    return;
  endif;
  assert way[w].state = M "snoop data pass on a clean line";

  -- A store can have become owned since the lookup cleared the marks.
  ClearOwned(l);
  if snpKind = SnpShared then
    SendData(upLink, UpDepth, SnpResp, l, S, st.data[w]);
    way[w].state := S;
    way[w].cleanPending := false;
  else
    SendData(upLink, UpDepth, SnpResp, l, I, st.data[w]);
    ClearReservations(l);
    Invalidate(w);
  endif;
  if wbValid & wbLine = l then
    wbHasData := false;
  endif;
  EndSnoop();
end;

procedure FillS2(var st: Stage; upgrade: boolean);
var m: MshrId;
    l: Line;
    w: Way;
    grant: LineState;
    joined: boolean;
begin
  m := st.mshr;
  l := mshr[m].line;
  w := mshr[m].way;
  if upgrade then
    assert Holds(w, l) & way[w].state = S "upgrade without its shared line";
    grant := M;
    compValid := false;
    compIssued := false;
    undefine compLine;
  else
    assert way[w].reserved & way[w].state = I "fill into a way that is not reserved";
    grant := fillState;
    way[w].tag := l;
    fillValid := false;
    fillIssued := false;
    undefine fillLine;
    undefine fillState;
    undefine fillVal;
  endif;
  -- An E grant with a store waiting goes to M at once, as a store hit would.
  if grant = E & exists u: Thread do mshr[m].ownWaiter[u] endexists then
    grant := M;
  endif;
  way[w].state := grant;
  way[w].reserved := false;
  way[w].cleanPending := false;
  Send(upLink, UpDepth, CompAck, l);

  -- Only a hardware prefetch that no request joined marks its line. A request
  -- that joined in the cycle before may still wait in its miss queue for the
  -- allocation slot, so the queued entries on the line count too.
  joined := exists u: Thread do
    mshr[m].waiter[u] | mshr[m].ownWaiter[u] |
    thread[u].demand.valid & thread[u].demand.line = l |
    thread[u].own.valid & thread[u].own.line = l
  endexists;
  way[w].prefetched := mshr[m].prefetch & !joined;
  assert !(way[w].prefetched & late[l]) "prefetched mark on a line that a request joined";
  late[l] := false;
  for u: Thread do
    if thread[u].prefetch.valid & thread[u].prefetch.line = l then
      undefine thread[u].prefetch;
      thread[u].prefetch.valid := false;
    endif;
  endfor;

  -- A fill on a line with a fill hold adds its waiters to it. The RTL gives
  -- it an entry of its own, which the free expiry here covers.
  if !SnoopWaits(l) & !hold[l].active then
    hold[l].active := true;
    for t: Thread do
      hold[l].waiter[t] := false;
      hold[l].sbWaiter[t] := false;
    endfor;
  endif;

  for t: Thread do
    if mshr[m].waiter[t] then
      -- The captured word takes the thread's own store buffer bytes too, because
      -- the entry may drain and the line leave before the load re-issues.
      if thread[t].op = Load then
        thread[t].captureValid := true;
        if thread[t].sb.valid & thread[t].sb.line = l then
          thread[t].capture := thread[t].sb.val;
          thread[t].captureExpect := thread[t].sb.val;
        else
          thread[t].capture := way[w].val;
          thread[t].captureExpect := latest[l];
        endif;
      endif;
      Wake(t);
      undefine thread[t].demand;
      thread[t].demand.valid := false;
      if hold[l].active & !SnoopWaits(l) then
        hold[l].waiter[t] := true;
      endif;
    endif;
    if mshr[m].ownWaiter[t] & !(!upgrade & grant = S & mshr[m].upgradeAfter) then
      mshr[m].ownWaiter[t] := false;
      undefine thread[t].own;
      thread[t].own.valid := false;
      thread[t].sb.asked := false;
      if grant = M | grant = E then
        if thread[t].sb.valid & thread[t].sb.line = l then
          thread[t].sb.owned := true;
          thread[t].sb.way := w;
          if hold[l].active & !SnoopWaits(l) then
            hold[l].sbWaiter[t] := true;
          endif;
        endif;
      endif;
    endif;
  endfor;
  if hold[l].active then
    CheckHold(l);
  endif;

  if !upgrade & grant = S & mshr[m].upgradeAfter then
    mshr[m].state := SM_A;
    mshr[m].upgradeAfter := false;
    for t: Thread do
      mshr[m].waiter[t] := false;
    endfor;
    Send(reqLink, ReqDepth, CleanUnique, l);
  else
    undefine mshr[m];
    mshr[m].valid := false;
  endif;
end;

procedure EvictS2(var st: Stage);
var w: Way;
    l: Line;
begin
  w := st.way;
  if way[w].state != I then
    l := way[w].tag;
  endif;
  assert way[w].evicting | way[w].state = I "eviction read of a line that is not evicting";
  assert !wbValid "eviction read without a free write-back buffer";
  wbTaken := false;

  -- A snoop may have downgraded the victim meanwhile, so it leaves clean.
  if way[w].state != M then
    if way[w].state != I then
      ClearOwned(l);
      ClearReservations(l);
      Invalidate(w);
      KeepUpgradeWay(w, l);
    else
      Invalidate(w);
    endif;
    return;
  endif;
  wbValid := true;
  wbClean := false;
  wbLine := l;
  wbVal := st.data[w];
  wbHasData := true;
  SendData(reqLink, ReqDepth, WriteBack, l, M, st.data[w]);
  ClearReservations(l);
  Invalidate(w);
end;

procedure CleanS2(var st: Stage);
var w: Way;
    l: Line;
begin
  w := st.way;
  l := maintLine;
  cleanPendingRead := false;
  maintIssued := false;
  wbTaken := false;
  -- The way takes no other line while the read is owed, and a line no longer
  -- M is left as it is
  assert way[w].state = I | Holds(w, l) "clean read found another line in its way";
  if Holds(w, l) & way[w].state = M then
    wbValid := true;
    wbClean := true;
    wbLine := l;
    wbVal := st.data[w];
    wbHasData := false;
    way[w].cleanPending := true;
    SendData(reqLink, ReqDepth, WriteClean, l, M, st.data[w]);
  endif;
  maintValid := false;
  undefine maintLine;
  undefine maintKind;
  undefine cleanWay;
end;

-- Sweeps and maintenance come back to a line under an upgrade. A tag parity
-- error there rewrites the tag from the MSHR, so the line stays.
procedure MaintS2(var st: Stage);
var l: Line;
    w: Way;
begin
  l := maintLine;
  maintIssued := false;
  if !st.hit then
    maintValid := false;
    undefine maintLine;
    undefine maintKind;
    return;
  endif;
  w := st.hitWay;
  if UpgradeOn(l) then
    if maintKind = Parity then
      maintValid := false;
      undefine maintLine;
      undefine maintKind;
    endif;
    return;
  endif;
  if Held(l) | Locked(l) | way[w].evicting | way[w].reserved then
    return;
  endif;

  switch maintKind
  case Inval, Parity:
    if way[w].state = M then
      if maintKind = Inval then
        way[w].reserved := false;
        way[w].evicting := true;
        evictPending[w] := true;
        ClearOwned(l);
      endif;
    else
      ClearOwned(l);
      ClearReservations(l);
      Invalidate(w);
      KeepUpgradeWay(w, l);
    endif;
  case Clean:
    if way[w].state = M then
      if wbValid then
        return;
      endif;
      cleanPendingRead := true;
      cleanWay := w;
      return;
    endif;
  endswitch;
  maintValid := false;
  undefine maintLine;
  undefine maintKind;
end;

procedure SideS2(var st: Stage);
var t: Thread;
begin
  if st.side = Drain then
    t := st.sideThread;
    for u: Thread do
      if u != t & thread[u].resValid & thread[u].resLine = st.sideLine then
        DropReservation(u);
      endif;
    endfor;
    undefine thread[t].sb;
    thread[t].sb.valid := false;
    if hold[st.sideLine].active & hold[st.sideLine].sbWaiter[t] then
      hold[st.sideLine].sbWaiter[t] := false;
      CheckHold(st.sideLine);
    endif;
    if thread[t].state = ParkedStore then
      Wake(t);
    endif;
  endif;
end;

-- S0 AND THE ARBITER

procedure SideWrite(w: Way; l: Line; v: Value; writer: Thread);
begin
  assert Holds(w, l) & (way[w].state = E | way[w].state = M)
    "side write into a way that does not own its line";
  way[w].state := M;
  way[w].val := v;
  way[w].cleanPending := false;
  Written(l, v, writer, false);
end;

procedure IssueSide(var st: Stage; kind: SideKind; t: Thread);
begin
  st.side := kind;
  st.sideThread := t;
  if kind = Drain then
    st.sideWay := thread[t].sb.way;
    st.sideLine := thread[t].sb.line;
    thread[t].sb.draining := true;
    SideWrite(thread[t].sb.way, thread[t].sb.line, thread[t].sb.val, t);
  else
    st.sideWay := scWay;
    st.sideLine := scLine;
    SideWrite(scWay, scLine, scVal, t);
    scValid := false;
    undefine scThread;
    undefine scWay;
    undefine scLine;
    undefine scVal;
  endif;
end;

-- An SC in S1 or S2 has read its word, so a drain into it must wait.
function AtomicInFlight(l: Line): boolean;
begin
  return exists s: 1..2 do
    stage[s].kind = CoreAccess & stage[s].op = SC & !stage[s].yield & stage[s].line = l
  endexists;
end;

-- The model has one set, so every SC pass is of the snooped set
function AtomicPassInSet(): boolean;
begin
  return exists s: 1..2 do
    stage[s].kind = CoreAccess & stage[s].op = SC & !stage[s].yield
  endexists;
end;

function DrainReady(t: Thread): boolean;
begin
  return thread[t].sb.valid & thread[t].sb.owned & !thread[t].sb.draining &
         !Locked(thread[t].sb.line) & !AtomicInFlight(thread[t].sb.line);
end;

-- No drain starts on the set of a snoop before its data pass
function DrainIssues(t: Thread): boolean;
begin
  return DrainReady(t) & !WayBusy(thread[t].sb.way) & !SnoopBeforeData();
end;

-- A side operation shares the slot only with a pass that leaves its bank free.
function SideFits(kind: MainKind; mainWay: Way; w: Way): boolean;
begin
  switch kind
  case NoMain, SnoopLookup, OwnLookup, MaintLookup, UpgradePass, MainPrefetch:
    return true;
  case FillPass, EvictRead, SnoopData, CleanRead:
    return mainWay != w;
  else
    return false;
  endswitch;
end;

function FillMshr(l: Line): MshrId;
var pick: MshrId;
begin
  for m: MshrId do
    if mshr[m].valid & mshr[m].line = l & (mshr[m].state = IS_D | mshr[m].state = IM_D) then
      pick := m;
    endif;
  endfor;
  return pick;
end;

function UpgradeMshr(l: Line): MshrId;
var pick: MshrId;
begin
  for m: MshrId do
    if mshr[m].valid & mshr[m].line = l & mshr[m].state = SM_A then
      pick := m;
    endif;
  endfor;
  return pick;
end;

-- A pass in S1 holds back the lookups that would read its set behind it
function S1Busy(): boolean;
begin
  return stage[1].kind != NoMain & stage[1].kind != SideForced;
end;

procedure S0(var st: Stage; coreValid: boolean; t: Thread; o: CoreOp; l: Line;
             drainValid: boolean; dt: Thread;
             prefetchValid: boolean; pt: Thread; pl: Line; pu: boolean);
var done: boolean;
begin
  undefine st;
  st.kind := NoMain;
  st.side := NoSide;
  done := false;

  -- A word lock holds back the data pass, not the lookup. A lookup that
  -- found its line held goes again once the hold has ended, which stands for
  -- the RTL's data read after a hold.
  if snpValid & !snpIssued & !snpData & !(snpHeld & Held(snpLine)) then
    st.kind := SnoopLookup;
    st.line := snpLine;
    snpIssued := true;
    snpHeld := false;
    done := true;
  endif;
  if !done & snpData & !snpIssued & !Locked(snpLine) & !AtomicPassInSet() then
    st.kind := SnoopData;
    st.way := snpWay;
    st.line := snpLine;
    snpIssued := true;
    done := true;
  endif;

  -- the SC write half goes in this slot, as a side write or forced
  if scValid & !WayBusy(scWay) & !(done & !SideFits(st.kind, st.way, scWay)) then
    if !done then
      st.kind := SideForced;
      done := true;
    endif;
    IssueSide(st, SCWrite, scThread);
  endif;

  if !done & drainValid & DrainIssues(dt) then
    st.kind := SideForced;
    IssueSide(st, Drain, dt);
    done := true;
  endif;

  if !done & fillValid & !fillIssued then
    fillIssued := true;
    st.kind := FillPass;
    st.mshr := FillMshr(fillLine);
    assert !isundefined(st.mshr) "fill without its MSHR";
    st.way := mshr[st.mshr].way;
    st.line := fillLine;
    done := true;
  endif;
  if !done & compValid & !compIssued then
    compIssued := true;
    st.kind := UpgradePass;
    st.mshr := UpgradeMshr(compLine);
    st.line := compLine;
    done := true;
  endif;
  for v: Way do
    if !done & evictPending[v] & !wbValid & !wbTaken & !S1Busy() then
      wbTaken := true;
      st.kind := EvictRead;
      st.way := v;
      evictPending[v] := false;
      done := true;
    endif;
  endfor;
  if !done & coreValid then
    st.kind := CoreAccess;
    if thread[t].state = Ready then
      opsLeft := opsLeft - 1;
    endif;
    st.thread := t;
    st.op := o;
    st.line := l;
    if o = SC then
      st.yield := DataPassWaits() | SnoopBeforeData() & !SnoopHoldWaitsFor(t);
      scYieldSeen := st.yield;
      scHeldPassSeen := !DataPassWaits() & SnoopBeforeData() & SnoopHoldWaitsFor(t);
    endif;
    thread[t].state := InPipe;
    thread[t].op := o;
    thread[t].line := l;
    if (o = Load | o = LR) & thread[t].sb.valid & thread[t].sb.line = l then
      st.expect := thread[t].sb.val;
    elsif o = Load | o = LR then
      st.expect := latest[l];
    endif;
    done := true;
  endif;
  if !done & prefetchValid then
    prefetchLeft := prefetchLeft - 1;
    st.kind := MainPrefetch;
    st.thread := pt;
    st.line := pl;
    st.unique := pu;
    done := true;
  endif;
  if !done & cleanPendingRead & !maintIssued & !wbValid & !wbTaken & !S1Busy() then
    wbTaken := true;
    st.kind := CleanRead;
    st.way := cleanWay;
    maintIssued := true;
    done := true;
  endif;
  if !done & maintValid & !maintIssued & !cleanPendingRead & !Locked(maintLine) &
     !S1Busy() then
    st.kind := MaintLookup;
    st.line := maintLine;
    st.maint := maintKind;
    maintIssued := true;
    done := true;
  endif;
  for u: Thread do
    if !done & thread[u].sb.valid & !thread[u].sb.owned & !thread[u].sb.asked &
       !S1Busy() then
      st.kind := OwnLookup;
      st.thread := u;
      st.line := thread[u].sb.line;
      done := true;
    endif;
  endfor;

  -- The fill writes its data here, so an access one cycle behind that hits
  -- through the state bypass reads the new data.
  switch st.kind
  case CoreAccess:
    for v: Way do
      if !isundefined(way[v].val) then
        st.data[v] := way[v].val;
      endif;
    endfor;
  case EvictRead, SnoopData, CleanRead:
    if !isundefined(way[st.way].val) then
      st.data[st.way] := way[st.way].val;
    endif;
  case FillPass:
    way[st.way].val := fillVal;
    st.data[st.way] := fillVal;
  else
  endswitch;

  if st.side = NoSide & drainValid & DrainIssues(dt) &
     SideFits(st.kind, st.way, thread[dt].sb.way) then
    IssueSide(st, Drain, dt);
  endif;
end;

procedure S1(var st: Stage);
var l: Line;
    t: Thread;
begin
  if st.kind = CoreAccess | st.kind = SnoopLookup | st.kind = MainPrefetch then
    st.seen := way;
    for w: Way do
      undefine st.seen[w].val;
      if way[w].state = I then
        undefine st.seen[w].tag;
      endif;
    endfor;
  endif;
  if st.kind = CoreAccess | st.kind = OwnLookup | st.kind = SnoopLookup |
     st.kind = MaintLookup | st.kind = MainPrefetch then
    l := st.line;
    st.hit := false;
    for w: Way do
      if Holds(w, l) then
        st.hit := true;
        st.hitWay := w;
      endif;
    endfor;
    st.forward := false;
    if st.kind = CoreAccess then
      t := st.thread;
      if thread[t].sb.valid & thread[t].sb.line = l then
        st.forward := true;
        st.forwardVal := thread[t].sb.val;
      endif;
    endif;
  endif;
  if st.kind = CoreAccess then
    for w: Way do
      if !st.hit | w != st.hitWay | st.op = Store then
        undefine st.data[w];
      endif;
    endfor;
  endif;
end;

-- S1 reads the line state without the write of the pass in S2 in the same
-- cycle. A way that the pass before changed makes a core access replay and a
-- snoop take the new state. Ownership, maintenance and eviction lookups are
-- never issued behind a pass in S1, so they read what it leaves.
function WayChanged(st: Stage; w: Way): boolean;
begin
  if st.seen[w].state != way[w].state | st.seen[w].reserved != way[w].reserved then
    return true;
  endif;
  if way[w].state = I then
    return false;
  endif;
  return st.seen[w].tag != way[w].tag | st.seen[w].evicting != way[w].evicting |
         st.seen[w].cleanPending != way[w].cleanPending;
end;

-- Misses of other sets share the MSHRs
function FreeMshrs(): 0..MshrCount;
var n: 0..MshrCount;
begin
  n := 0;
  for m: MshrId do
    if !mshr[m].valid then
      n := n + 1;
    endif;
  endfor;
  assert n >= otherHeld "more MSHRs busy than there are";
  return n - otherHeld;
end;

-- Queued entries that will take an MSHR of their own
function QueuedPrimaries(): 0..MaxPrimaries;
var n: 0..MaxPrimaries;
begin
  n := 0;
  if otherQueued then
    n := 1;
  endif;
  for t: Thread do
    if thread[t].demand.valid & thread[t].demand.hasWay & !MshrOn(thread[t].demand.line) then
      n := n + 1;
    endif;
    if thread[t].own.valid & thread[t].own.hasWay & !MshrOn(thread[t].own.line) then
      n := n + 1;
    endif;
    if thread[t].prefetch.valid & !MshrOn(thread[t].prefetch.line) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- A hardware prefetch is dropped wherever a core access would replay, on a
-- line present in a state its kind needs, on a line that a miss already
-- covers, and when MSHRs are short. A PREFETCH.W that finds its line in S
-- queues an upgrade (CleanUnique). A line in the write-back buffer gets a
-- victim and waits in the queue for the buffer's WbAck, as a core prefetch
-- does. Its thread never sees it.
procedure PrefetchS2(var st: Stage);
var t: Thread;
    l: Line;
    w: Way;
    ok: boolean;
    found: boolean;
begin
  t := st.thread;
  l := st.line;
  if exists v: Way do WayChanged(st, v) endexists | Locked(l) then
    return;
  endif;
  if st.hit then
    w := st.hitWay;
    if !st.unique | way[w].state != S | way[w].evicting then
      return;
    endif;
  endif;
  if MshrOn(l) | MissQueued(l) | thread[t].prefetch.valid then
    return;
  endif;
  if FreeMshrs() < QueuedPrimaries() + PrefetchMinFree then
    roomDropSeen := true;
    return;
  endif;
  prefetchQueuedNow := true;
  if st.hit then
    QueueMiss(ok, thread[t].prefetch, l, true, w, true);
  elsif InBuffer(l) then
    FindVictim(found, w);
    if !found then
      return;
    endif;
    TakeVictim(w);
    undefine thread[t].prefetch;
    thread[t].prefetch.valid := true;
    thread[t].prefetch.line := l;
    thread[t].prefetch.unique := st.unique;
    thread[t].prefetch.upgrade := false;
    thread[t].prefetch.aged := false;
    thread[t].prefetch.hasWay := true;
    thread[t].prefetch.way := w;
  else
    QueueMiss(ok, thread[t].prefetch, l, st.unique, 0, false);
  endif;
end;

procedure S2(var st: Stage);
begin
  if st.kind = CoreAccess & exists w: Way do WayChanged(st, w) endexists then
    Replay(st.thread);
    SideS2(st);
    return;
  endif;
  if st.kind = SnoopLookup then
    st.hit := false;
    for w: Way do
      if Holds(w, st.line) then
        st.hit := true;
        st.hitWay := w;
      endif;
    endfor;
  endif;
  switch st.kind
  case CoreAccess: CoreS2(st);
  case MainPrefetch: PrefetchS2(st);
  case OwnLookup: OwnS2(st);
  case SnoopLookup: SnoopLookupS2(st);
  case SnoopData: SnoopDataS2(st);
  case FillPass: FillS2(st, false);
  case UpgradePass: FillS2(st, true);
  case EvictRead: EvictS2(st);
  case CleanRead: CleanS2(st);
  case MaintLookup: MaintS2(st);
  else
  endswitch;
  SideS2(st);
end;

-- UNITS OUTSIDE THE PIPELINE

function Entry(t: Thread; c: MissClass): MissEntry;
begin
  switch c
  case DemandMiss: return thread[t].demand;
  case OwnMiss: return thread[t].own;
  else return thread[t].prefetch;
  endswitch;
end;

-- An entry of another queue, or of another class, that will take an MSHR for l
function OtherQueued(t: Thread; c: MissClass; l: Line): boolean;
begin
  return exists u: Thread do
    (thread[u].demand.valid & thread[u].demand.line = l & thread[u].demand.hasWay &
      !(u = t & c = DemandMiss)) |
    (thread[u].own.valid & thread[u].own.line = l & thread[u].own.hasWay &
      !(u = t & c = OwnMiss)) |
    (thread[u].prefetch.valid & thread[u].prefetch.line = l & !(u = t & c = PrefetchMiss))
  endexists;
end;

procedure Drop(t: Thread; c: MissClass);
begin
  switch c
  case DemandMiss:
    undefine thread[t].demand;
    thread[t].demand.valid := false;
    Wake(t);
  case OwnMiss:
    undefine thread[t].own;
    thread[t].own.valid := false;
    thread[t].sb.asked := false;
  else
    error "queued hardware prefetch dropped";
  endswitch;
end;

procedure Allocate(t: Thread; c: MissClass);
var entry: MissEntry;
    done: boolean;
begin
  entry := Entry(t, c);
  done := false;
  for m: MshrId do
    if !done & mshr[m].valid & mshr[m].line = entry.line then
      assert c != PrefetchMiss "hardware prefetch joined an MSHR";
      if c = DemandMiss then
        mshr[m].waiter[t] := true;
      else
        mshr[m].ownWaiter[t] := true;
      endif;
      if entry.unique & !mshr[m].unique then
        mshr[m].unique := true;
        if mshr[m].state = Pending then
        elsif mshr[m].state = IS_D then
          mshr[m].upgradeAfter := true;
        endif;
      endif;
      done := true;
    endif;
  endfor;
  if done then
    return;
  endif;

  -- A joined miss whose older miss has gone is dropped and the access tries
  -- again.
  if !entry.hasWay & !InBuffer(entry.line) & !OtherQueued(t, c, entry.line) then
    Drop(t, c);
    return;
  endif;
  assert !entry.upgrade | Holds(entry.way, entry.line) & way[entry.way].state = S
    "queued upgrade without its shared line";
  if !entry.hasWay then
    return;
  endif;
  for m: MshrId do
    if !done & !mshr[m].valid then
      undefine mshr[m];
      mshr[m].valid := true;
      mshr[m].line := entry.line;
      mshr[m].unique := entry.unique;
      mshr[m].upgradeAfter := false;
      mshr[m].prefetch := c = PrefetchMiss;
      mshr[m].way := entry.way;
      mshr[m].state := Pending;
      for u: Thread do
        mshr[m].waiter[u] := false;
        mshr[m].ownWaiter[u] := false;
      endfor;
      if c = DemandMiss then
        mshr[m].waiter[t] := true;
      elsif c = OwnMiss then
        mshr[m].ownWaiter[t] := true;
      endif;
      if entry.upgrade then
        mshr[m].state := SM_A;
        Send(reqLink, ReqDepth, CleanUnique, entry.line);
      endif;
      done := true;
    endif;
  endfor;
end;

-- A prefetch queued by this cycle's S2 is offered from the next cycle, as
-- every entry is in the RTL, so misses of other sets can come between.
function QueuedNow(t: Thread): boolean;
begin
  return prefetchQueuedNow & stage[2].kind = MainPrefetch & stage[2].thread = t;
end;

-- A queued hardware prefetch that a request joined allocates in that
-- request's class, and one queued too long in the ownership class.
function PrefetchClass(t: Thread): MissClass;
var l: Line;
begin
  l := thread[t].prefetch.line;
  if exists u: Thread do thread[u].demand.valid & thread[u].demand.line = l endexists then
    return DemandMiss;
  endif;
  if exists u: Thread do thread[u].own.valid & thread[u].own.line = l endexists |
     thread[t].prefetch.aged then
    return OwnMiss;
  endif;
  return PrefetchMiss;
end;

-- The prefetch class allocates while the queued primaries, itself included,
-- leave PrefetchMinFree - 1 MSHRs free.
function PrefetchGrantRoom(): boolean;
begin
  return FreeMshrs() + 1 >= QueuedPrimaries() + PrefetchMinFree;
end;

-- An entry that waits behind another thread's miss or a write-back buffer is
-- not offered, so it never takes the allocation slot from one that can move.
function Offered(t: Thread; c: MissClass): boolean;
var entry: MissEntry;
begin
  if c = DemandMiss &
     exists m: MshrId do mshr[m].valid & mshr[m].waiter[t] endexists |
     c = OwnMiss &
     exists m: MshrId do mshr[m].valid & mshr[m].ownWaiter[t] endexists then
    return false;
  endif;
  entry := Entry(t, c);
  if !entry.valid then
    return false;
  endif;
  if MshrOn(entry.line) then
    return c != PrefetchMiss;
  endif;
  if !entry.hasWay then
    return !InBuffer(entry.line) & !OtherQueued(t, c, entry.line);
  endif;
  if InBuffer(entry.line) then
    return false;
  endif;
  if c = PrefetchMiss & QueuedNow(t) then
    return false;
  endif;
  if c = PrefetchMiss & PrefetchClass(t) = PrefetchMiss & !PrefetchGrantRoom() then
    return false;
  endif;
  return FreeMshrs() > 0;
end;

-- A request has joined the queued prefetch of thread t
function PrefetchJoined(t: Thread): boolean;
var l: Line;
begin
  l := thread[t].prefetch.line;
  return exists u: Thread do
    thread[u].demand.valid & thread[u].demand.line = l |
    thread[u].own.valid & thread[u].own.line = l
  endexists;
end;

-- A joined or aged prefetch needs only a free MSHR, whatever the room
function UrgentPrefetch(t: Thread): boolean;
var l: Line;
begin
  if !thread[t].prefetch.valid then
    return false;
  endif;
  l := thread[t].prefetch.line;
  return !MshrOn(l) & !InBuffer(l) & !QueuedNow(t) &
         (thread[t].prefetch.aged | PrefetchJoined(t));
end;

-- Each cycle the miss queues offer one entry to the MSHRs, demand misses
-- first, then ownership, then prefetches, and an MSHR whose way is free sends
-- its request.
procedure MissUnits();
var done: boolean;
    room: boolean;
    urgent: boolean;
begin
  done := false;
  room := PrefetchGrantRoom();
  urgent := FreeMshrs() > 0 &
    exists t: Thread do UrgentPrefetch(t) endexists;
  for c: MissClass do
    for t: Thread do
      if !done & Offered(t, c) & c != PrefetchMiss then
        Allocate(t, c);
        done := true;
      endif;
      if !done & Offered(t, PrefetchMiss) & PrefetchClass(t) = c then
        if !room & PrefetchJoined(t) then
          joinedOverRoom := true;
        elsif !room & thread[t].prefetch.aged then
          agedOverRoom := true;
        endif;
        Allocate(t, PrefetchMiss);
        done := true;
      endif;
    endfor;

    -- the other sets' miss comes after this set's demand misses
    if !done & otherQueued & !otherWaits & c = DemandMiss & FreeMshrs() > 0 then
      otherHeld := otherHeld + 1;
      otherQueued := false;
      done := true;
    endif;
  endfor;
  assert !urgent | done "a joined or aged prefetch waited with an MSHR free";

  for m: MshrId do
    if mshr[m].valid & mshr[m].state = Pending & way[mshr[m].way].state = I &
       !EvictOwed(mshr[m].way) & reqLink.count < ReqDepth then
      if mshr[m].unique then
        mshr[m].state := IM_D;
        Send(reqLink, ReqDepth, ReadUnique, mshr[m].line);
      else
        mshr[m].state := IS_D;
        Send(reqLink, ReqDepth, ReadShared, mshr[m].line);
      endif;
    endif;
  endfor;
end;

procedure Receive();
var msg: Msg;
begin
  if rspLink.count = 0 | rspLink.slot[0].kind = Comp & compValid then
    return;
  endif;
  msg := rspLink.slot[0];
  Pop(rspLink);
  if msg.kind = Comp then
    assert UpgradeOn(msg.line) "Comp without an upgrade";
    compValid := true;
    compLine := msg.line;
  else
    assert wbValid & wbLine = msg.line "WbAck without a write-back buffer";
    if wbClean then
      for w: Way do
        if Holds(w, msg.line) & way[w].state = M & way[w].cleanPending then
          way[w].state := E;
          way[w].cleanPending := false;
        endif;
      endfor;
    endif;
    wbValid := false;
    undefine wbClean;
    undefine wbLine;
    undefine wbVal;
    undefine wbHasData;
  endif;
end;

procedure Cycle(coreValid: boolean; t: Thread; o: CoreOp; l: Line;
                drainValid: boolean; dt: Thread;
                prefetchValid: boolean; pt: Thread; pl: Line; pu: boolean);
begin
  roomDropSeen := false;
  joinedOverRoom := false;
  agedOverRoom := false;
  coreUpgradeKept := false;
  prefetchUpgradeKept := false;
  scYieldSeen := false;
  scUnderHoldSeen := false;
  scHeldPassSeen := false;
  S1(stage[1]);
  S2(stage[2]);
  S0(stage[0], coreValid, t, o, l, drainValid, dt, prefetchValid, pt, pl, pu);
  MissUnits();
  prefetchQueuedNow := false;
  Receive();
  stage[2] := stage[1];
  stage[1] := stage[0];
  undefine stage[0];
  stage[0].kind := NoMain;
  stage[0].side := NoSide;
end;

function EventsSpent(): 0..OpBudget + PeerBudget + MaintBudget + PrefetchBudget + OtherBudget;
begin
  return (OpBudget - opsLeft) + (PeerBudget - peerLeft) + (MaintBudget - maintLeft) +
         (PrefetchBudget - prefetchLeft) + (OtherBudget - otherLeft);
end;

function EventLeft(): boolean;
var ordinary: 0..OpBudget + PeerBudget + MaintBudget;
begin
  ordinary := (OpBudget - opsLeft) + (PeerBudget - peerLeft) + (MaintBudget - maintLeft);
  return ordinary < OrdinaryBudget & EventsSpent() < EventBudget;
end;

function CanRequest(t: Thread; o: CoreOp; l: Line): boolean;
begin
  switch thread[t].state
  case Ready:
    return opsLeft > 0 & EventLeft();
  case Retry:
    return thread[t].op = o & thread[t].line = l;
  else
    return false;
  endswitch;
end;

-- CYCLE

function Drained(): boolean;
begin
  return
    forall t: Thread do
      thread[t].state = Ready & !thread[t].sb.valid &
      !thread[t].demand.valid & !thread[t].own.valid & !thread[t].prefetch.valid
    endforall &
    forall m: MshrId do !mshr[m].valid endforall &
    forall s: 0..2 do stage[s].kind = NoMain & stage[s].side = NoSide endforall &
    forall l: Line do !hold[l].active & home[l].busy = HomeFree endforall &
    forall t: Thread do !lrHold[t].valid endforall &
    forall w: Way do !evictPending[w] & !way[w].reserved endforall &
    !wbValid & !wbTaken & !scValid & !snpValid & !fillValid & !compValid & !maintValid &
    otherHeld = 0 & !otherQueued &
    reqLink.count = 0 & upLink.count = 0 & rspLink.count = 0;
end;

function CanPrefetch(): boolean;
begin
  return prefetchLeft > 0 & EventsSpent() < EventBudget;
end;

function CanMissElsewhere(): boolean;
begin
  return otherLeft > 0 & !otherQueued & EventsSpent() < EventBudget;
end;

ruleset t: Thread; o: CoreOp; l: Line; dt: Thread do
  rule "cycle with a core request and a drain"
    CanRequest(t, o, l) & DrainReady(dt)
  ==>
  var pt: Thread;
      pl: Line;
  begin
    undefine pt;
    undefine pl;
    Cycle(true, t, o, l, true, dt, false, pt, pl, false);
  endrule;
end;

ruleset t: Thread; o: CoreOp; l: Line do
  rule "cycle with a core request"
    CanRequest(t, o, l)
  ==>
  var dt: Thread;
      pt: Thread;
      pl: Line;
  begin
    undefine dt;
    undefine pt;
    undefine pl;
    Cycle(true, t, o, l, false, dt, false, pt, pl, false);
  endrule;
end;

-- A prefetch candidate goes when no core request does, which is how the
-- arbiter orders them.
ruleset pt: Thread; pl: Line; pu: boolean; dt: Thread do
  rule "cycle with a prefetch candidate and a drain"
    CanPrefetch() & DrainReady(dt)
  ==>
  var t: Thread;
      o: CoreOp;
      l: Line;
  begin
    undefine t;
    undefine o;
    undefine l;
    Cycle(false, t, o, l, true, dt, true, pt, pl, pu);
  endrule;
end;

ruleset pt: Thread; pl: Line; pu: boolean do
  rule "cycle with a prefetch candidate"
    CanPrefetch()
  ==>
  var t: Thread;
      o: CoreOp;
      l: Line;
      dt: Thread;
  begin
    undefine t;
    undefine o;
    undefine l;
    undefine dt;
    Cycle(false, t, o, l, false, dt, true, pt, pl, pu);
  endrule;
end;

ruleset dt: Thread do
  rule "cycle with a drain"
    DrainReady(dt)
  ==>
  var t: Thread;
      o: CoreOp;
      l: Line;
  begin
    undefine t;
    undefine o;
    undefine l;
    Cycle(false, t, o, l, true, dt, false, t, l, false);
  endrule;
end;

rule "idle cycle"
  !Drained()
==>
var t: Thread;
    o: CoreOp;
    l: Line;
begin
  undefine t;
  undefine o;
  undefine l;
  Cycle(false, t, o, l, false, t, false, t, l, false);
endrule;

ruleset t: Thread do
  rule "LR hold expires"
    lrHold[t].valid
  ==>
  begin
    EndLRHold(t);
  endrule;

  -- The 64-cycle age of a queued prefetch may come at any time. Without
  -- misses of other sets the room rule never holds a queued prefetch back and
  -- no entry of the ownership class competes with it, so the age is left out.
  rule "queued prefetch ages"
    OtherBudget > 0 & thread[t].prefetch.valid & !thread[t].prefetch.aged &
    !MshrOn(thread[t].prefetch.line)
  ==>
  begin
    thread[t].prefetch.aged := true;
  endrule;
end;

-- OTHER SETS

-- Misses of other sets take MSHRs at once, or take fewer and queue one
-- demand miss, which may first wait for a write-back buffer of its set.
ruleset held: 0..MshrCount; queue: boolean; waits: boolean do
  rule "misses of other sets"
    CanMissElsewhere() & held <= FreeMshrs() &
    (queue & held < MshrCount | !queue & held > 0 & !waits)
  ==>
  begin
    otherLeft := otherLeft - 1;
    otherHeld := otherHeld + held;
    if queue then
      otherQueued := true;
      otherWaits := waits;
    endif;
  endrule;
end;

rule "miss of another set completes"
  otherHeld > 0
==>
begin
  otherHeld := otherHeld - 1;
endrule;

rule "write-back buffer of another set acknowledged"
  otherQueued & otherWaits
==>
begin
  otherWaits := false;
endrule;

ruleset l: Line do
  rule "fill hold expires"
    hold[l].active
  ==>
  begin
    EndHold(l);
  endrule;

  ruleset k: MaintKind do
    rule "maintenance request"
      !maintValid & maintLeft > 0 & EventLeft()
    ==>
    begin
      maintLeft := maintLeft - 1;
      maintValid := true;
      maintKind := k;
      maintLine := l;
      maintIssued := false;
    endrule;
  end;
end;

-- HOME AND PEER

-- The peer writes once each time it takes ownership.
procedure PeerWrites(l: Line);
var nobody: Thread;
begin
  undefine nobody;
  Written(l, 1 - latest[l], nobody, true);
end;

rule "home takes request"
  reqLink.count > 0 & home[reqLink.slot[0].line].busy = HomeFree &
  rspLink.count < RspDepth &
  (reqLink.slot[0].kind = WriteBack | reqLink.slot[0].kind = WriteClean | !fillValid)
==>
var msg: Msg;
    l: Line;
begin
  msg := reqLink.slot[0];
  Pop(reqLink);
  l := msg.line;
  switch msg.kind
  case WriteBack, WriteClean:
    if home[l].us = UsOwner then
      home[l].mem := msg.val;
      if msg.kind = WriteBack then
        home[l].us := UsNone;
      endif;
    endif;
    Send(rspLink, RspDepth, WbAck, l);
  case ReadShared:
    if home[l].peer = PeerM then
      home[l].mem := latest[l];
      home[l].peer := PeerS;
    endif;
    assert home[l].mem = latest[l] "home serves stale data";
    home[l].busy := HomeOurs;
    fillValid := true;
    fillLine := l;
    fillVal := home[l].mem;
    if home[l].peer = PeerS then
      fillState := S;
      home[l].us := UsShared;
    else
      fillState := E;
      home[l].us := UsOwner;
    endif;
  case ReadUnique, CleanUnique:
    if home[l].peer = PeerM then
      home[l].mem := latest[l];
    endif;
    home[l].peer := PeerI;
    assert home[l].mem = latest[l] "home serves stale data";
    home[l].busy := HomeOurs;
    if msg.kind = CleanUnique & home[l].us = UsShared then
      Send(rspLink, RspDepth, Comp, l);
    else
      fillValid := true;
      fillLine := l;
      fillVal := home[l].mem;
      fillState := M;
    endif;
    home[l].us := UsOwner;
  else
    error "unexpected request";
  endswitch;
endrule;

rule "home sinks response"
  upLink.count > 0
==>
var msg: Msg;
    l: Line;
begin
  msg := upLink.slot[0];
  Pop(upLink);
  l := msg.line;
  if msg.kind = CompAck then
    assert home[l].busy = HomeOurs "CompAck without a grant";
    home[l].busy := HomeFree;
  else
    assert home[l].busy = HomePeer "SnpResp without a snoop";
    if msg.hasData then
      home[l].mem := msg.val;
    endif;
    assert home[l].mem = latest[l] "dirty data lost";
    if home[l].snoopUnique then
      home[l].peer := PeerM;
      home[l].us := UsNone;
      PeerWrites(l);
    else
      home[l].peer := PeerS;
      if msg.state = S then
        home[l].us := UsShared;
      else
        home[l].us := UsNone;
      endif;
    endif;
    home[l].busy := HomeFree;
    undefine home[l].snoopUnique;
  endif;
endrule;

ruleset l: Line do
  rule "peer reads"
    home[l].busy = HomeFree & home[l].peer = PeerI & !snpValid & peerLeft > 0 & EventLeft()
  ==>
  begin
    peerLeft := peerLeft - 1;
    if home[l].us = UsOwner then
      home[l].busy := HomePeer;
      home[l].snoopUnique := false;
      snpValid := true;
      snpKind := SnpShared;
      snpLine := l;
      snpIssued := false;
      snpData := false;
      snpHeld := false;
    else
      assert home[l].mem = latest[l] "home serves stale data";
      home[l].peer := PeerS;
    endif;
  endrule;

  rule "peer takes ownership"
    home[l].busy = HomeFree & home[l].peer != PeerM & !snpValid & peerLeft > 0 &
    EventLeft()
  ==>
  begin
    peerLeft := peerLeft - 1;
    if home[l].us != UsNone then
      home[l].busy := HomePeer;
      home[l].snoopUnique := true;
      snpValid := true;
      snpKind := SnpUnique;
      snpLine := l;
      snpIssued := false;
      snpData := false;
      snpHeld := false;
    else
      assert home[l].mem = latest[l] "home serves stale data";
      home[l].peer := PeerM;
      PeerWrites(l);
    endif;
  endrule;

  rule "peer evicts"
    home[l].busy = HomeFree & home[l].peer != PeerI
  ==>
  begin
    if home[l].peer = PeerM then
      home[l].mem := latest[l];
    endif;
    home[l].peer := PeerI;
  endrule;
end;

-- A drained state with every budget spent toggles a flag, so that only a
-- state that cannot drain is left without a move.
rule "finished"
  Drained() & !(opsLeft > 0 & EventLeft()) & !(maintLeft > 0 & EventLeft()) &
  !(peerLeft > 0 & EventLeft()) & !CanPrefetch() & !CanMissElsewhere()
==>
begin
  finished := !finished;
endrule;

-- START

startstate
begin
  undefine way;
  for w: Way do
    way[w].state := I;
    way[w].cleanPending := false;
    way[w].evicting := false;
    way[w].reserved := false;
    way[w].prefetched := false;
    evictPending[w] := false;
  endfor;
  undefine stage;
  for s: 0..2 do
    stage[s].kind := NoMain;
    stage[s].side := NoSide;
  endfor;
  undefine thread;
  for t: Thread do
    thread[t].state := Ready;
    thread[t].resValid := false;
    thread[t].lrIntact := false;
    thread[t].captureValid := false;
    thread[t].sb.valid := false;
    thread[t].demand.valid := false;
    thread[t].own.valid := false;
    thread[t].prefetch.valid := false;
  endfor;
  undefine mshr;
  for m: MshrId do
    mshr[m].valid := false;
  endfor;
  undefine hold;
  undefine lrHold;
  for t: Thread do
    lrHold[t].valid := false;
  endfor;
  for l: Line do
    hold[l].active := false;
    undefine home[l];
    home[l].us := UsNone;
    home[l].peer := PeerI;
    home[l].mem := 0;
    home[l].busy := HomeFree;
    latest[l] := 0;
    late[l] := false;
  endfor;
  wbValid := false;
  wbTaken := false;
  scValid := false;
  snpValid := false;
  snpIssued := false;
  snpData := false;
  snpHeld := false;
  fillValid := false;
  fillIssued := false;
  compValid := false;
  compIssued := false;
  maintValid := false;
  maintIssued := false;
  cleanPendingRead := false;
  opsLeft := OpBudget;
  peerLeft := PeerBudget;
  maintLeft := MaintBudget;
  prefetchLeft := PrefetchBudget;
  finished := false;
  otherHeld := 0;
  otherQueued := false;
  otherWaits := false;
  otherLeft := OtherBudget;
  prefetchQueuedNow := false;
  roomDropSeen := false;
  joinedOverRoom := false;
  agedOverRoom := false;
  coreUpgradeKept := false;
  prefetchUpgradeKept := false;
  scYieldSeen := false;
  scUnderHoldSeen := false;
  scHeldPassSeen := false;
  reqLink.count := 0;
  upLink.count := 0;
  rspLink.count := 0;
  undefine reqLink.slot;
  undefine upLink.slot;
  undefine rspLink.slot;
end;

-- CHECKS

invariant "single writer or multiple readers"
  forall w: Way do
    way[w].state = I |
    (way[w].state = S & home[way[w].tag].peer != PeerM) |
    home[way[w].tag].peer = PeerI
  endforall;

invariant "every copy holds the latest write"
  forall w: Way do way[w].state = I | way[w].val = latest[way[w].tag] endforall;

invariant "a line has one way"
  forall v: Way do forall w: Way do
    v = w | way[v].state = I | way[w].state = I | way[v].tag != way[w].tag
  endforall endforall;

invariant "an owned entry points at its line in E or M"
  forall t: Thread do
    !thread[t].sb.valid | !thread[t].sb.owned |
    Holds(thread[t].sb.way, thread[t].sb.line) &
    (way[thread[t].sb.way].state = E | way[thread[t].sb.way].state = M)
  endforall;

invariant "a reservation is on a line that is here"
  forall t: Thread do !thread[t].resValid | Present(thread[t].resLine) endforall;

invariant "only a present line carries the prefetched mark"
  forall w: Way do !way[w].prefetched | way[w].state != I endforall;

invariant "a reserved way has its miss"
  forall w: Way do
    !way[w].reserved |
    exists m: MshrId do mshr[m].valid & mshr[m].way = w endexists |
    exists t: Thread do
      thread[t].demand.valid & thread[t].demand.hasWay & thread[t].demand.way = w |
      thread[t].own.valid & thread[t].own.hasWay & thread[t].own.way = w |
      thread[t].prefetch.valid & thread[t].prefetch.hasWay & thread[t].prefetch.way = w
    endexists
  endforall;

-- A line in S taken from under a queued store or SC upgrade needs four core
-- or peer events, which only the first run has.
cover "queued store or SC upgrade keeps its way after losing its line"
  OrdinaryBudget < 4 | coreUpgradeKept;

-- The runs with a prefetch must reach the path of a hardware prefetch that
-- upgrades a line in S. Its line can be taken while the upgrade is queued
-- only with three core or peer events. A prefetch that waits for the
-- write-back buffer also needs a maintenance request, which the prefetch run
-- leaves out.
cover "hardware PREFETCH.W upgrades a line in S"
  PrefetchBudget = 0 |
  exists m: MshrId do mshr[m].valid & mshr[m].prefetch & mshr[m].state = SM_A endexists;

cover "queued hardware PREFETCH.W keeps its way after losing its line"
  PrefetchBudget = 0 | OrdinaryBudget < 3 | prefetchUpgradeKept;

cover "hardware prefetch waits for the write-back buffer"
  PrefetchBudget = 0 | MaintBudget = 0 |
  exists t: Thread do
    thread[t].prefetch.valid & thread[t].prefetch.hasWay & !thread[t].prefetch.upgrade &
    InBuffer(thread[t].prefetch.line)
  endexists;

-- The shortage run must reach the drop for want of MSHRs and the allocation
-- of a joined and of an aged prefetch that the room rule would hold back.
cover "hardware prefetch dropped for want of MSHRs"
  PrefetchBudget = 0 | OtherBudget = 0 | roomDropSeen;

cover "joined prefetch allocated over the room rule"
  PrefetchBudget = 0 | OtherBudget = 0 | joinedOverRoom;

cover "aged prefetch allocated over the room rule"
  PrefetchBudget = 0 | OtherBudget = 0 | agedOverRoom;

-- Every run must reach an SC that yields to a snoop of its set. An SC under
-- its own LR hold with a snoop of the line waiting needs an LR, the SC and
-- a peer request, which only the first two runs have.
cover "SC yields to a snoop before its data pass"
  scYieldSeen;

cover "SC completes under its LR hold with a snoop waiting for the hold"
  OrdinaryBudget < 3 | scUnderHoldSeen;

-- An SC of a thread that a hold waits for does not yield to a snoop of a
-- held line unless its data pass is offered. It needs an LR, a peer
-- request and the SC, which only the first two runs have.
cover "SC that a hold waits for passes a snoop of the set"
  OrdinaryBudget < 3 | scHeldPassSeen;
