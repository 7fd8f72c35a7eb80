-- Message model of the L1 MESI protocol: two L1 caches and the L2 home, one line

const
  CacheCount: 2;
  LinkDepth: 2;
  FailBound: 3;                        -- SC failures in a row before the loop check fires
  HoldMayExpireBeforeReissue: false;   -- true drops the fill hold assumption of the loop check

type
  Cache: scalarset(CacheCount);
  Value: 0..1;
  LineState: enum { I, S, E, M };
  MshrState: enum { NoMshr, IS_D, IM_D, SM_A };
  BufferState: enum { NoBuffer, WB_A, WC_A };
  HoldKind: enum { NoHold, FillHold, LRHold };
  Op: enum { Idle, Load, Store, LR, SC };
  Mode: enum { FreeOps, OneReset, LRSCLoop };

  MsgKind: enum {
    ReadShared, ReadUnique, CleanUnique, WriteBack, WriteClean,
    Comp, WbAck, CompData,
    SnpShared, SnpUnique,
    SnpResp, CompAck
  };

  Msg: record
    kind: MsgKind;
    state: LineState;      -- CompData grant or SnpResp final state
    hasData: boolean;
    dirty: boolean;
    val: Value;
  end;

  Link: record
    count: 0..LinkDepth;
    slot: array [0..LinkDepth-1] of Msg;
  end;

  CacheRec: record
    state: LineState;
    val: Value;
    cleanPending: boolean;
    mshr: MshrState;
    buffer: BufferState;
    bufferVal: Value;
    bufferHasData: boolean;   -- cleared once the buffer copy is stale or given away
    reserved: boolean;
    hold: HoldKind;
    op: Op;
    nextOp: Op;               -- LR/SC loop mode only
    lrIntact: boolean;        -- ghost, no other cache wrote since the LR
  end;

  HomeRec: record
    mem: Value;
    hasOwner: boolean;
    owner: Cache;
    sharer: array [Cache] of boolean;
    busy: boolean;
    requester: Cache;
    kind: MsgKind;
    snoopWait: array [Cache] of boolean;
    ackWait: boolean;
    ended: boolean;           -- requester was reset, no grant goes out
  end;

var
  cache: array [Cache] of CacheRec;
  home: HomeRec;
  reqLink: array [Cache] of Link;       -- request, L1 to L2
  upRspLink: array [Cache] of Link;     -- response and data, L1 to L2
  snpLink: array [Cache] of Link;       -- snoop, L2 to L1
  downRspLink: array [Cache] of Link;   -- response, L2 to L1
  downDatLink: array [Cache] of Link;   -- data, L2 to L1
  latest: Value;                        -- ghost, last write in coherence order
  mode: Mode;
  resetDone: boolean;
  scFails: 0..FailBound;

-- LINKS

procedure Push(var link: Link; msg: Msg);
begin
  assert link.count < LinkDepth "link overflow";
  link.slot[link.count] := msg;
  link.count := link.count + 1;
end;

procedure Pop(var link: Link);
begin
  for i: 0..LinkDepth-2 do
    link.slot[i] := link.slot[i+1];
  endfor;
  undefine link.slot[LinkDepth-1];
  link.count := link.count - 1;
end;

procedure SendCtl(var link: Link; kind: MsgKind);
var msg: Msg;
begin
  undefine msg;
  msg.kind := kind;
  msg.hasData := false;
  Push(link, msg);
end;

procedure SendData(var link: Link; kind: MsgKind; state: LineState; dirty: boolean; val: Value);
var msg: Msg;
begin
  undefine msg;
  msg.kind := kind;
  msg.state := state;
  msg.hasData := true;
  msg.dirty := dirty;
  msg.val := val;
  Push(link, msg);
end;

procedure SendResp(var link: Link; state: LineState);
var msg: Msg;
begin
  undefine msg;
  msg.kind := SnpResp;
  msg.state := state;
  msg.hasData := false;
  Push(link, msg);
end;

function LinksEmpty(): boolean;
begin
  return forall c: Cache do
    reqLink[c].count = 0 & upRspLink[c].count = 0 & snpLink[c].count = 0 &
    downRspLink[c].count = 0 & downDatLink[c].count = 0
  endforall;
end;

-- CACHE ACTIONS

procedure Write(c: Cache);
begin
  cache[c].state := M;
  cache[c].val := 1 - cache[c].val;
  cache[c].cleanPending := false;
  latest := cache[c].val;
  for d: Cache do
    if d != c then
      cache[d].lrIntact := false;
    endif;
  endfor;
end;

procedure Finish(c: Cache; next: Op);
begin
  cache[c].op := Idle;
  if mode = LRSCLoop then
    cache[c].nextOp := next;
  endif;
end;

function Hits(c: Cache): boolean;
begin
  switch cache[c].op
  case Load, LR:
    return cache[c].state != I;
  case Store:
    return cache[c].state = E | cache[c].state = M;
  case SC:
    return !cache[c].reserved | cache[c].state = E | cache[c].state = M;
  else
    return false;
  endswitch;
end;

-- A miss to the line waits while a write-back buffer holds it.
function CanAccess(c: Cache): boolean;
begin
  return Hits(c) | (cache[c].mshr = NoMshr & cache[c].buffer = NoBuffer);
end;

procedure Miss(c: Cache; mshr: MshrState; kind: MsgKind);
begin
  cache[c].mshr := mshr;
  SendCtl(reqLink[c], kind);
end;

procedure Access(c: Cache);
begin
  if cache[c].hold = FillHold then
    cache[c].hold := NoHold;
  endif;

  switch cache[c].op
  case Load:
    if cache[c].state != I then
      assert cache[c].val = latest "load returned a stale value";
      Finish(c, Idle);
    else
      Miss(c, IS_D, ReadShared);
    endif;

  case LR:
    if cache[c].state != I then
      assert cache[c].val = latest "LR returned a stale value";
      cache[c].reserved := true;
      cache[c].lrIntact := true;
      if snpLink[c].count = 0 then
        cache[c].hold := LRHold;
      endif;
      Finish(c, SC);
    else
      Miss(c, IS_D, ReadShared);
    endif;

  case Store:
    if cache[c].state = E | cache[c].state = M then
      Write(c);
      Finish(c, Idle);
    elsif cache[c].state = S then
      Miss(c, SM_A, CleanUnique);
    else
      Miss(c, IM_D, ReadUnique);
    endif;

  case SC:
    if cache[c].hold = LRHold then
      cache[c].hold := NoHold;
    endif;
    if !cache[c].reserved then
      if mode = LRSCLoop then
        assert scFails < FailBound "LR/SC loops livelock";
        scFails := scFails + 1;
      endif;
      Finish(c, LR);
    elsif cache[c].state = E | cache[c].state = M then
      assert cache[c].lrIntact "SC succeeded over another cache's write";
      Write(c);
      cache[c].reserved := false;
      scFails := 0;
      Finish(c, LR);
    elsif cache[c].state = S then
      Miss(c, SM_A, CleanUnique);
    else
      error "reservation on an invalid line";
    endif;
  endswitch;
end;

-- The line is installed, CompAck goes out and the parked thread is woken.
procedure Install(c: Cache; state: LineState);
begin
  cache[c].state := state;
  cache[c].cleanPending := false;
  cache[c].mshr := NoMshr;
  SendCtl(upRspLink[c], CompAck);
  if snpLink[c].count = 0 then
    cache[c].hold := FillHold;
  endif;
end;

-- HOME ACTIONS

procedure Snoop(kind: MsgKind; d: Cache);
begin
  home.snoopWait[d] := true;
  SendCtl(snpLink[d], kind);
end;

procedure Close();
begin
  home.busy := false;
  home.ackWait := false;
  home.ended := false;
  undefine home.requester;
  undefine home.kind;
end;

procedure Respond();
var r: Cache;
begin
  if home.ended then
    Close();
    return;
  endif;
  r := home.requester;
  switch home.kind
  case ReadShared:
    if exists d: Cache do d != r & home.sharer[d] endexists then
      home.sharer[r] := true;
      SendData(downDatLink[r], CompData, S, false, home.mem);
    else
      home.hasOwner := true;
      home.owner := r;
      home.sharer[r] := false;
      SendData(downDatLink[r], CompData, E, false, home.mem);
    endif;

  case ReadUnique, CleanUnique:
    if home.kind = CleanUnique & home.sharer[r] then
      SendCtl(downRspLink[r], Comp);
    else
      SendData(downDatLink[r], CompData, M, false, home.mem);
    endif;
    for d: Cache do
      home.sharer[d] := false;
    endfor;
    home.hasOwner := true;
    home.owner := r;
  endswitch;
  home.ackWait := true;
end;

function SnoopsDone(): boolean;
begin
  return forall d: Cache do !home.snoopWait[d] endforall;
end;

-- THREAD

ruleset c: Cache do

  ruleset o: Op do
    rule "issue"
      mode != LRSCLoop & o != Idle & cache[c].op = Idle
    ==>
    begin
      cache[c].op := o;
      if CanAccess(c) then
        Access(c);
      endif;
    endrule;
  endruleset;

  rule "issue in loop"
    mode = LRSCLoop & cache[c].op = Idle
  ==>
  begin
    cache[c].op := cache[c].nextOp;
    if CanAccess(c) then
      Access(c);
    endif;
  endrule;

  rule "re-issue"
    cache[c].op != Idle & cache[c].mshr = NoMshr & CanAccess(c)
  ==>
  begin
    Access(c);
  endrule;

  rule "fill hold expires"
    HoldMayExpireBeforeReissue & cache[c].hold = FillHold
  ==>
  begin
    cache[c].hold := NoHold;
  endrule;

  rule "LR hold expires"
    cache[c].hold = LRHold
  ==>
  begin
    cache[c].hold := NoHold;
  endrule;

  -- Eviction, sweep and maintenance alike, and never a line in SM_A.
  rule "evict"
    mode != LRSCLoop & cache[c].state != I & cache[c].mshr = NoMshr &
    cache[c].hold = NoHold & (cache[c].state != M | cache[c].buffer = NoBuffer)
  ==>
  begin
    if cache[c].state = M then
      cache[c].buffer := WB_A;
      cache[c].bufferVal := cache[c].val;
      cache[c].bufferHasData := true;
      SendData(reqLink[c], WriteBack, M, true, cache[c].val);
    endif;
    cache[c].state := I;
    undefine cache[c].val;
    cache[c].cleanPending := false;
    cache[c].reserved := false;
  endrule;

  rule "clean"
    mode != LRSCLoop & cache[c].state = M & cache[c].buffer = NoBuffer
  ==>
  begin
    cache[c].buffer := WC_A;
    cache[c].bufferVal := cache[c].val;
    cache[c].bufferHasData := false;   -- the array still answers for the line
    cache[c].cleanPending := true;
    SendData(reqLink[c], WriteClean, M, true, cache[c].val);
  endrule;

-- L2 TO L1

  rule "receive CompData"
    downDatLink[c].count > 0
  ==>
  var msg: Msg;
  begin
    msg := downDatLink[c].slot[0];
    Pop(downDatLink[c]);
    if cache[c].mshr = IS_D then
      assert msg.state = S | msg.state = E "IS_D got CompData M";
    elsif cache[c].mshr = IM_D then
      assert msg.state = M "IM_D got a shared grant";
    else
      error "CompData without a waiting MSHR";
    endif;
    assert cache[c].state = I "CompData for a valid line";
    cache[c].val := msg.val;
    Install(c, msg.state);
  endrule;

  rule "receive Comp or WbAck"
    downRspLink[c].count > 0
  ==>
  var msg: Msg;
  begin
    msg := downRspLink[c].slot[0];
    Pop(downRspLink[c]);
    if msg.kind = Comp then
      assert cache[c].mshr = SM_A "Comp without an upgrade";
      assert cache[c].state = S "upgrade lost its line";
      Install(c, M);
    else
      assert msg.kind = WbAck "unexpected response kind";
      assert cache[c].buffer != NoBuffer "WbAck without a write-back buffer";
      if cache[c].buffer = WC_A & cache[c].state = M & cache[c].cleanPending then
        cache[c].state := E;
        cache[c].cleanPending := false;
      endif;
      cache[c].buffer := NoBuffer;
      undefine cache[c].bufferVal;
      undefine cache[c].bufferHasData;
    endif;
  endrule;

  rule "receive snoop"
    snpLink[c].count > 0 & cache[c].hold = NoHold
  ==>
  var kind: MsgKind;
      final: LineState;
  begin
    kind := snpLink[c].slot[0].kind;
    Pop(snpLink[c]);
    if kind = SnpShared then
      final := S;
    else
      assert kind = SnpUnique "unexpected snoop kind";
      final := I;
      cache[c].reserved := false;
      if cache[c].mshr = SM_A then
        cache[c].mshr := IM_D;
      endif;
    endif;

    switch cache[c].state
    case M:
      SendData(upRspLink[c], SnpResp, final, true, cache[c].val);
      if cache[c].buffer = WC_A then
        cache[c].bufferHasData := false;
      endif;
    case E, S:
      SendResp(upRspLink[c], final);
    case I:
      if cache[c].buffer = WB_A & cache[c].bufferHasData then
        SendData(upRspLink[c], SnpResp, I, true, cache[c].bufferVal);
        cache[c].bufferHasData := false;
      else
        SendResp(upRspLink[c], I);
      endif;
    endswitch;

    if cache[c].state != I then
      cache[c].state := final;
      cache[c].cleanPending := false;
      if final = I then
        undefine cache[c].val;
      endif;
    endif;
  endrule;

-- HOME

  rule "home takes request"
    !home.busy & reqLink[c].count > 0
  ==>
  var msg: Msg;
  begin
    msg := reqLink[c].slot[0];
    Pop(reqLink[c]);
    switch msg.kind
    case WriteBack, WriteClean:
      -- Data from a cache that no longer owns the line is stale.
      if home.hasOwner & home.owner = c then
        home.mem := msg.val;
        if msg.kind = WriteBack then
          home.hasOwner := false;
          undefine home.owner;
        endif;
      endif;
      SendCtl(downRspLink[c], WbAck);

    case ReadShared:
      home.busy := true;
      home.requester := c;
      home.kind := msg.kind;
      if home.hasOwner & home.owner != c then
        Snoop(SnpShared, home.owner);
      else
        Respond();
      endif;

    case ReadUnique, CleanUnique:
      home.busy := true;
      home.requester := c;
      home.kind := msg.kind;
      for d: Cache do
        if d != c & (home.sharer[d] | (home.hasOwner & home.owner = d)) then
          Snoop(SnpUnique, d);
        endif;
      endfor;
      if SnoopsDone() then
        Respond();
      endif;

    else
      error "unexpected request kind";
    endswitch;
  endrule;

  rule "home sinks response"
    upRspLink[c].count > 0
  ==>
  var msg: Msg;
  begin
    msg := upRspLink[c].slot[0];
    Pop(upRspLink[c]);
    if msg.kind = SnpResp then
      assert home.busy & home.snoopWait[c] "SnpResp without a snoop";
      home.snoopWait[c] := false;
      if msg.hasData & msg.dirty then
        home.mem := msg.val;
      endif;
      home.sharer[c] := msg.state = S;
      if home.hasOwner & home.owner = c then
        home.hasOwner := false;
        undefine home.owner;
      endif;
      if SnoopsDone() then
        Respond();
      endif;
    else
      assert msg.kind = CompAck "unexpected response kind";
      assert home.busy & home.ackWait & home.requester = c "CompAck without a grant";
      Close();
    endif;
  endrule;

-- RESET OF ONE CACHE

  -- The home ends the cache's open transaction, drops what is in flight to and
  -- from it and lists it as holding nothing. Data only this cache held is lost,
  -- so the ghost value falls back to what the home will serve.
  rule "reset cache"
    mode = OneReset & !resetDone
  ==>
  var peerOwns: boolean;
  begin
    resetDone := true;
    peerOwns := exists d: Cache do
      d != c & (cache[d].state != I | home.hasOwner & home.owner = d)
    endexists;

    cache[c].state := I;
    undefine cache[c].val;
    cache[c].cleanPending := false;
    cache[c].mshr := NoMshr;
    cache[c].buffer := NoBuffer;
    undefine cache[c].bufferVal;
    undefine cache[c].bufferHasData;
    cache[c].reserved := false;
    cache[c].hold := NoHold;
    cache[c].op := Idle;
    cache[c].lrIntact := false;
    reqLink[c].count := 0;
    upRspLink[c].count := 0;
    snpLink[c].count := 0;
    downRspLink[c].count := 0;
    downDatLink[c].count := 0;
    undefine reqLink[c].slot;
    undefine upRspLink[c].slot;
    undefine snpLink[c].slot;
    undefine downRspLink[c].slot;
    undefine downDatLink[c].slot;

    home.sharer[c] := false;
    if home.hasOwner & home.owner = c then
      home.hasOwner := false;
      undefine home.owner;
    endif;
    if !peerOwns then
      latest := home.mem;
    endif;
    if home.busy then
      if home.requester = c then
        if home.ackWait then
          Close();
        else
          home.ended := true;
        endif;
      endif;
      if home.snoopWait[c] then
        home.snoopWait[c] := false;
        if SnoopsDone() then
          Respond();
        endif;
      endif;
    endif;
  endrule;

endruleset;

-- START

procedure Reset(m: Mode);
begin
  undefine cache;
  for c: Cache do
    cache[c].state := I;
    cache[c].cleanPending := false;
    cache[c].mshr := NoMshr;
    cache[c].buffer := NoBuffer;
    cache[c].reserved := false;
    cache[c].hold := NoHold;
    cache[c].op := Idle;
    cache[c].lrIntact := false;
    if m = LRSCLoop then
      cache[c].nextOp := LR;
    endif;
    reqLink[c].count := 0;
    upRspLink[c].count := 0;
    snpLink[c].count := 0;
    downRspLink[c].count := 0;
    downDatLink[c].count := 0;
    undefine reqLink[c].slot;
    undefine upRspLink[c].slot;
    undefine snpLink[c].slot;
    undefine downRspLink[c].slot;
    undefine downDatLink[c].slot;
  endfor;
  undefine home;
  home.mem := 0;
  home.hasOwner := false;
  home.busy := false;
  home.ackWait := false;
  home.ended := false;
  for c: Cache do
    home.sharer[c] := false;
    home.snoopWait[c] := false;
  endfor;
  latest := 0;
  mode := m;
  resetDone := false;
  scFails := 0;
end;

startstate "any operations"
begin
  Reset(FreeOps);
end;

startstate "any operations and one reset"
begin
  Reset(OneReset);
end;

startstate "LR/SC loops"
begin
  Reset(LRSCLoop);
end;

-- CHECKS

invariant "single writer or multiple readers"
  forall c: Cache do forall d: Cache do
    c = d | cache[c].state = I | cache[d].state = I |
    (cache[c].state = S & cache[d].state = S)
  endforall endforall;

invariant "every copy holds the latest write"
  forall c: Cache do cache[c].state = I | cache[c].val = latest endforall;

invariant "home lists every owner and sharer"
  forall c: Cache do
    (cache[c].state != E & cache[c].state != M | home.hasOwner & home.owner = c) &
    (cache[c].state != S | home.sharer[c] | home.hasOwner & home.owner = c)
  endforall;

invariant "no dirty data lost"
  !(LinksEmpty() & !home.busy &
    forall c: Cache do cache[c].state != M & cache[c].buffer = NoBuffer endforall) |
  home.mem = latest;

invariant "reservation only on a valid line"
  forall c: Cache do !cache[c].reserved | cache[c].state != I endforall;

liveness "every operation completes and the links drain"
  LinksEmpty() & !home.busy &
  forall c: Cache do cache[c].op = Idle endforall;
