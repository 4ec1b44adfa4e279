-- Cross-socket coherence protocol, message level

const
  NumSockets: 3;
  NumLines: 1;
  QueueMax: 5;
  SharedPool: 1;
  CtlMax: 4;

  -- a second line of the same home, kept only as a user of the shared
  -- tracker entries, reserves and Retry path
  OtherLine: false;

  -- pushes, back-invalidations and consults of the modelled lines; the
  -- two-line run leaves them out
  PushOn: true;
  VictimOn: true;
  LocalOn: true;

  -- RdOwn and Upgrade from the requesters, and so their write-backs
  RemoteWriteOn: true;

  -- settled fixes, switched off one at a time by the failure runs
  FixSnoopFromWriteBack: true;
  FixUpgradeToRdOwn: true;
  FixUpgradeWhileSnpInvOpen: true;
  FixPushDropOnOwnRequest: true;

type
  -- the home is a state variable, so the sockets are symmetric and the
  -- verifier keeps one state of each permutation of the two requesters
  Socket: scalarset(NumSockets);
  Line: 0..NumLines-1;
  Value: 0..1;
  QueueIndex: 0..QueueMax-1;
  QueueCount: 0..QueueMax;
  OwedCount: 0..2;

  CacheState: enum { CacheI, CacheS, CacheE, CacheM };

  MsgType: enum {
    RdShared, RdOwn, Upgrade,
    SnpShared, SnpInv,
    SnpRsp, CompAck, PushAck,
    CompUpgrade, WbAck, Retry, CreditGrant,
    DataS, DataM, SnpRspData, WriteBack, PushData
  };

  Message: record
    mtype: MsgType;
    src: Socket;
    dst: Socket;
    line: Line;
    data: Value;
    flag: boolean;
  end;

  Slot: record
    valid: boolean;
    data: Value;
    flag: boolean;
  end;

  CacheLine: record
    state: CacheState;
    data: Value;
  end;

  RtKind: enum { RtNone, RtRdShared, RtRdOwn, RtUpgrade, RtWriteBack };
  SnoopKind: enum { SnoopNone, SnoopShared, SnoopInv };

  RtEntry: record
    kind: RtKind;
    retried: boolean;
    convert: boolean;
    pushServed: boolean;
    upgradeQueued: boolean;
    upgradeHasData: boolean;
    upgradeData: Value;
    writeBackData: Value;
    snoop: SnoopKind;
    pushValid: boolean;
    pushData: Value;
  end;

  TxKind: enum {
    TxRdShared, TxRdOwn, TxUpgrade, TxWriteBack,
    TxConsultShared, TxConsultOwn, TxPush, TxBackInv
  };

  Transaction: record
    kind: TxKind;
    source: Socket;
    writer: Socket;
    data: Value;
  end;

  Phase: enum { PhaseNew, PhaseSnoop, PhaseAck };

  HomeTracker: record
    queue: array [QueueIndex] of Transaction;
    count: QueueCount;
    phase: Phase;
    pending: array [Socket] of boolean;
    hasData: boolean;
    snoopData: Value;
  end;

  -- entries of the one home, shared by its lines
  Pool: record
    sharedFree: 0..SharedPool;
    owed: array [Socket] of OwedCount;
    reserved: array [Socket] of OwedCount;
    grantDue: 0..SharedPool;
    pushBusy: boolean;
    evictBusy: boolean;
  end;

  -- Retry and CreditGrant from the home to one socket, in order
  CtlIndex: 0..CtlMax-1;
  CtlCount: 0..CtlMax;
  -- value NumLines stands for the other line
  PoolLine: 0..NumLines;
  CtlMsg: record
    grant: boolean;
    line: PoolLine;
  end;
  CtlQueue: record
    count: CtlCount;
    entry: array [CtlIndex] of CtlMsg;
  end;

  -- retried requests of one RT, oldest first
  RetryIndex: 0..NumLines;
  RetryCount: 0..NumLines+1;
  RetryQueue: record
    count: RetryCount;
    line: array [RetryIndex] of PoolLine;
  end;

  OtherState: enum { OtherIdle, OtherSent, OtherRetrySent, OtherRetried, OtherHeld };

  DirEntry: record
    present: boolean;
    owned: boolean;
    vector: array [Socket] of boolean;
  end;

  PushSlot: record
    armed: boolean;
    writer: Socket;
    reader: Socket;
  end;

var
  net: array [Line] of array [Socket] of array [MsgType] of Slot;
  cache: array [Socket] of array [Line] of CacheLine;
  rt: array [Socket] of array [Line] of RtEntry;
  ht: array [Line] of HomeTracker;
  pool: Pool;
  ctl: array [Socket] of CtlQueue;
  retryOrder: array [Socket] of RetryQueue;
  otherRt: array [Socket] of OtherState;
  dir: array [Line] of DirEntry;
  push: array [Line] of PushSlot;
  memory: array [Line] of Value;
  localWait: array [Line] of boolean;
  lastWrite: array [Line] of Value;
  draining: boolean;
  home: Socket;

-- helpers

-- every line has the same home, so the lines share its tracker
function HomeOf(line: Line): Socket;
begin
  return home;
end;

function IsRemote(s: Socket; line: Line): boolean;
begin
  return s != HomeOf(line);
end;

function ToHome(mtype: MsgType): boolean;
begin
  switch mtype
  case RdShared, RdOwn, Upgrade, WriteBack, SnpRsp, SnpRspData, CompAck, PushAck:
    return true;
  else
    return false;
  endswitch;
end;

-- one slot per line, remote socket and message type, delivered in any order
procedure Send(mtype: MsgType; src: Socket; dst: Socket; line: Line;
               data: Value; hasData: boolean; flag: boolean);
var remote: Socket;
begin
  if ToHome(mtype) then
    remote := src;
  else
    remote := dst;
  endif;
  assert !net[line][remote][mtype].valid "two messages of one type in flight";
  net[line][remote][mtype].valid := true;
  net[line][remote][mtype].flag := flag;
  if hasData then
    net[line][remote][mtype].data := data;
  endif;
end;

procedure SendCtl(mtype: MsgType; src: Socket; dst: Socket; line: Line; flag: boolean);
begin
  Send(mtype, src, dst, line, 0, false, flag);
end;

procedure SendData(mtype: MsgType; src: Socket; dst: Socket; line: Line; data: Value);
begin
  Send(mtype, src, dst, line, data, true, false);
end;

procedure ClearRt(s: Socket; line: Line);
var keepValid: boolean;
var keepData: Value;
var keepSnoop: SnoopKind;
begin
  -- the push buffer and a snoop at the socket outlive the transaction
  keepValid := rt[s][line].pushValid;
  if keepValid then
    keepData := rt[s][line].pushData;
  endif;
  keepSnoop := rt[s][line].snoop;
  undefine rt[s][line];
  rt[s][line].kind := RtNone;
  rt[s][line].snoop := keepSnoop;
  rt[s][line].pushValid := keepValid;
  if keepValid then
    rt[s][line].pushData := keepData;
  endif;
end;

function VectorEmpty(line: Line): boolean;
begin
  if !dir[line].present then
    return true;
  endif;
  for s: Socket do
    if dir[line].vector[s] then
      return false;
    endif;
  endfor;
  return true;
end;

function PendingEmpty(line: Line): boolean;
begin
  for s: Socket do
    if ht[line].pending[s] then
      return false;
    endif;
  endfor;
  return true;
end;

procedure DirAllocate(line: Line);
begin
  if !dir[line].present then
    dir[line].present := true;
    dir[line].owned := false;
    for s: Socket do
      dir[line].vector[s] := false;
    endfor;
  endif;
end;

function RemoteOwner(line: Line): boolean;
begin
  return dir[line].present & dir[line].owned;
end;

-- home tracker pool

procedure SendPoolCtl(s: Socket; grant: boolean; line: PoolLine);
var n: CtlCount;
begin
  n := ctl[s].count;
  assert n < CtlMax "Retry and CreditGrant queue overflow";
  undefine ctl[s].entry[n];
  ctl[s].entry[n].grant := grant;
  if !grant then
    ctl[s].entry[n].line := line;
  endif;
  ctl[s].count := n + 1;
end;

-- A freed entry goes to an owed source if there is one. Which owed source
-- gets it is left to the rule below, a free choice that covers the
-- tracker's round-robin.
procedure FreeShared();
begin
  if exists s: Socket do pool.owed[s] > 0 endexists then
    pool.grantDue := pool.grantDue + 1;
  else
    pool.sharedFree := pool.sharedFree + 1;
  endif;
end;

procedure Enqueue(line: Line; kind: TxKind; source: Socket; writer: Socket;
                  data: Value; hasData: boolean);
var n: QueueCount;
begin
  n := ht[line].count;
  assert n < QueueMax "home queue overflow";
  undefine ht[line].queue[n];
  ht[line].queue[n].kind := kind;
  ht[line].queue[n].source := source;
  if kind = TxPush then
    ht[line].queue[n].writer := writer;
  endif;
  if hasData then
    ht[line].queue[n].data := data;
  endif;
  ht[line].count := n + 1;
end;

procedure Finish(line: Line);
var kind: TxKind;
begin
  kind := ht[line].queue[0].kind;
  for i: QueueIndex do
    if i < QueueMax - 1 then
      ht[line].queue[i] := ht[line].queue[i + 1];
    endif;
  endfor;
  undefine ht[line].queue[QueueMax - 1];
  ht[line].count := ht[line].count - 1;
  ht[line].phase := PhaseNew;
  for s: Socket do
    ht[line].pending[s] := false;
  endfor;
  ht[line].hasData := false;
  undefine ht[line].snoopData;

  switch kind
  case TxPush:
    pool.pushBusy := false;
  case TxBackInv:
    pool.evictBusy := false;
  else
    FreeShared();
  endswitch;
end;

function QueuedFrom(line: Line; s: Socket): boolean;
begin
  for i: QueueIndex do
    if i < ht[line].count then
      if ht[line].queue[i].kind != TxPush & ht[line].queue[i].kind != TxBackInv
         & ht[line].queue[i].kind != TxConsultShared
         & ht[line].queue[i].kind != TxConsultOwn
         & ht[line].queue[i].source = s then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure SnoopHolders(line: Line; mtype: MsgType; skip: Socket; skipValid: boolean);
begin
  if dir[line].present then
    for s: Socket do
      if dir[line].vector[s] & !(skipValid & s = skip) then
        ht[line].pending[s] := true;
        SendCtl(mtype, HomeOf(line), s, line, false);
      endif;
    endfor;
  endif;
end;

-- m_req toward the on-die home, served at once (socket rule 2)
procedure LocalRead(line: Line; invalidate: boolean; var v: Value);
var h: Socket;
begin
  h := HomeOf(line);
  if cache[h][line].state = CacheM then
    memory[line] := cache[h][line].data;
  endif;
  if invalidate then
    undefine cache[h][line];
    cache[h][line].state := CacheI;
  elsif cache[h][line].state != CacheI then
    cache[h][line].state := CacheS;
  endif;
  v := memory[line];
end;

-- start the head transaction
-- writer of an ownership grant
function GrantWriter(line: Line): Socket;
begin
  if ht[line].queue[0].kind = TxConsultOwn then
    return HomeOf(line);
  endif;
  return ht[line].queue[0].source;
end;

function IsGrant(kind: TxKind): boolean;
begin
  return kind = TxRdOwn | kind = TxUpgrade | kind = TxConsultOwn;
end;

function ArmAllowed(line: Line; reader: Socket): boolean;
begin
  return PushOn & !draining & IsGrant(ht[line].queue[0].kind)
    & IsRemote(reader, line) & reader != GrantWriter(line);
end;

procedure Start(line: Line; arm: boolean; reader: Socket);
var t: Transaction;
var h: Socket;
var cancel: boolean;
begin
  t := ht[line].queue[0];
  h := HomeOf(line);

  -- an ownership grant arms the line or kills its armed push
  if IsGrant(t.kind) then
    undefine push[line];
    push[line].armed := arm;
    if arm then
      push[line].writer := GrantWriter(line);
      push[line].reader := reader;
    endif;
  endif;

  switch t.kind
  case TxRdShared, TxConsultShared:
    if RemoteOwner(line) then
      for s: Socket do
        if dir[line].vector[s] & s != t.source then
          ht[line].pending[s] := true;
          SendCtl(SnpShared, h, s, line, false);
        endif;
      endfor;
    endif;
  case TxRdOwn, TxUpgrade:
    SnoopHolders(line, SnpInv, t.source, true);
  case TxConsultOwn:
    SnoopHolders(line, SnpInv, h, false);
  case TxPush:
    cancel := dir[line].present & dir[line].vector[t.source];
    cancel := cancel | QueuedFrom(line, t.source);
    if t.writer = h then
      cancel := cancel | RemoteOwner(line);
    else
      cancel := cancel | !(RemoteOwner(line) & dir[line].vector[t.writer]);
    endif;
    if cancel then
      ht[line].phase := PhaseAck;
      Finish(line);
      return;
    endif;
    if t.writer != h then
      ht[line].pending[t.writer] := true;
      SendCtl(SnpShared, h, t.writer, line, false);
    endif;
  case TxWriteBack:
    if RemoteOwner(line) & dir[line].vector[t.source] then
      memory[line] := t.data;
      dir[line].vector[t.source] := false;
      dir[line].owned := false;
    endif;
    SendCtl(WbAck, h, t.source, line, false);
    ht[line].phase := PhaseAck;
    Finish(line);
    return;
  case TxBackInv:
    -- snoops were sent when the victim was chosen
  endswitch;
  ht[line].phase := PhaseSnoop;
end;

-- every snoop answered
procedure Complete(line: Line);
var t: Transaction;
var h: Socket;
var v: Value;
begin
  t := ht[line].queue[0];
  h := HomeOf(line);
  switch t.kind
  case TxRdShared:
    if ht[line].hasData then
      memory[line] := ht[line].snoopData;
      v := ht[line].snoopData;
    else
      LocalRead(line, false, v);
    endif;
    DirAllocate(line);
    dir[line].owned := false;
    dir[line].vector[t.source] := true;
    SendData(DataS, h, t.source, line, v);
    ht[line].phase := PhaseAck;

  case TxRdOwn, TxUpgrade:
    DirAllocate(line);
    if t.kind = TxUpgrade & dir[line].vector[t.source] & !ht[line].hasData then
      LocalRead(line, true, v);
      SendCtl(CompUpgrade, h, t.source, line, false);
    else
      if ht[line].hasData then
        v := ht[line].snoopData;
      else
        LocalRead(line, true, v);
      endif;
      SendData(DataM, h, t.source, line, v);
    endif;
    for s: Socket do
      dir[line].vector[s] := (s = t.source);
    endfor;
    dir[line].owned := true;
    ht[line].phase := PhaseAck;

  case TxConsultShared:
    if ht[line].hasData then
      memory[line] := ht[line].snoopData;
    endif;
    if dir[line].present then
      dir[line].owned := false;
    endif;
    cache[h][line].data := memory[line];
    if VectorEmpty(line) then
      cache[h][line].state := CacheE;
    else
      cache[h][line].state := CacheS;
    endif;
    localWait[line] := false;
    Finish(line);

  case TxConsultOwn:
    if ht[line].hasData then
      cache[h][line].data := ht[line].snoopData;
    elsif cache[h][line].state = CacheI then
      cache[h][line].data := memory[line];
    endif;
    cache[h][line].state := CacheM;
    if dir[line].present then
      dir[line].owned := false;
    endif;
    localWait[line] := false;
    Finish(line);

  case TxPush:
    if ht[line].hasData then
      memory[line] := ht[line].snoopData;
      v := ht[line].snoopData;
    elsif t.writer = h then
      LocalRead(line, false, v);
    else
      v := memory[line];
    endif;
    DirAllocate(line);
    dir[line].owned := false;
    dir[line].vector[t.source] := true;
    SendData(PushData, h, t.source, line, v);
    ht[line].phase := PhaseAck;

  case TxBackInv:
    if ht[line].hasData then
      memory[line] := ht[line].snoopData;
    endif;
    Finish(line);

  else
    error "complete of an unexpected transaction";
  endswitch;
end;

-- home side receive
procedure HomeReceive(msg: Message);
var line: Line;
var r: Socket;
var kind: TxKind;
begin
  line := msg.line;
  r := msg.src;
  switch msg.mtype
  case RdShared, RdOwn, Upgrade, WriteBack:
    switch msg.mtype
    case RdShared: kind := TxRdShared;
    case RdOwn: kind := TxRdOwn;
    case Upgrade: kind := TxUpgrade;
    case WriteBack: kind := TxWriteBack;
    endswitch;
    -- a held entry goes to any request of its socket, not only the resend
    if pool.reserved[r] > 0 then
      pool.reserved[r] := pool.reserved[r] - 1;
    elsif pool.sharedFree > 0 then
      pool.sharedFree := pool.sharedFree - 1;
    else
      assert pool.owed[r] < 2 "owed count overflow";
      pool.owed[r] := pool.owed[r] + 1;
      SendPoolCtl(r, false, line);
      return;
    endif;
    if msg.mtype = WriteBack then
      Enqueue(line, kind, r, r, msg.data, true);
    else
      Enqueue(line, kind, r, r, 0, false);
    endif;

  case SnpRsp, SnpRspData:
    if ht[line].count = 0 | ht[line].phase != PhaseSnoop | !ht[line].pending[r] then
      error "unexpected snoop response";
    endif;
    ht[line].pending[r] := false;
    if msg.mtype = SnpRspData then
      assert !ht[line].hasData "two dirty copies";
      ht[line].hasData := true;
      ht[line].snoopData := msg.data;
    endif;
    if dir[line].present & ht[line].queue[0].kind != TxBackInv then
      if msg.flag then
        dir[line].owned := false;
      else
        dir[line].vector[r] := false;
        if VectorEmpty(line) then
          dir[line].owned := false;
        endif;
      endif;
    endif;

  case CompAck:
    if ht[line].count = 0 | ht[line].phase != PhaseAck
       | ht[line].queue[0].source != r
       | !(ht[line].queue[0].kind = TxRdShared | ht[line].queue[0].kind = TxRdOwn
           | ht[line].queue[0].kind = TxUpgrade) then
      error "unexpected CompAck";
    endif;
    Finish(line);

  case PushAck:
    if ht[line].count = 0 | ht[line].phase != PhaseAck
       | ht[line].queue[0].kind != TxPush | ht[line].queue[0].source != r then
      error "unexpected PushAck";
    endif;
    if !msg.flag then
      dir[line].vector[r] := false;
    endif;
    Finish(line);

  else
    error "unexpected message at the home";
  endswitch;
end;

-- requester side receive
procedure Deliver(s: Socket; line: Line; state: CacheState; data: Value);
begin
  cache[s][line].state := state;
  cache[s][line].data := data;
end;

procedure SendRequest(s: Socket; line: Line);
var e: RtEntry;
begin
  e := rt[s][line];
  switch e.kind
  case RtRdShared:
    SendCtl(RdShared, s, HomeOf(line), line, false);
  case RtRdOwn:
    SendCtl(RdOwn, s, HomeOf(line), line, false);
  case RtUpgrade:
    SendCtl(Upgrade, s, HomeOf(line), line, false);
  case RtWriteBack:
    SendData(WriteBack, s, HomeOf(line), line, e.writeBackData);
  endswitch;
end;

procedure StartUpgrade(s: Socket; line: Line; convert: boolean);
begin
  ClearRt(s, line);
  rt[s][line].retried := false;
  if convert then
    rt[s][line].kind := RtRdOwn;
    rt[s][line].pushValid := false;
    undefine rt[s][line].pushData;
  else
    rt[s][line].kind := RtUpgrade;
    rt[s][line].convert := false;
    rt[s][line].upgradeHasData := rt[s][line].pushValid;
    if rt[s][line].pushValid then
      rt[s][line].upgradeData := rt[s][line].pushData;
      rt[s][line].pushValid := false;
      undefine rt[s][line].pushData;
    endif;
  endif;
  SendRequest(s, line);
end;

procedure RequesterReceive(msg: Message; keep: boolean);
var convert: boolean;
var s: Socket;
var line: Line;
var h: Socket;
begin
  s := msg.dst;
  line := msg.line;
  h := msg.src;
  switch msg.mtype
  case DataS:
    if rt[s][line].kind != RtRdShared then
      error "unexpected DataS";
    endif;
    if !rt[s][line].pushServed then
      Deliver(s, line, CacheS, msg.data);
    endif;
    SendCtl(CompAck, s, h, line, false);
    if rt[s][line].upgradeQueued then
      convert := rt[s][line].convert;
      StartUpgrade(s, line, convert);
    else
      ClearRt(s, line);
    endif;

  case DataM:
    if rt[s][line].kind != RtRdOwn & rt[s][line].kind != RtUpgrade then
      error "unexpected DataM";
    endif;
    Deliver(s, line, CacheM, msg.data);
    SendCtl(CompAck, s, h, line, false);
    ClearRt(s, line);

  case CompUpgrade:
    if rt[s][line].kind != RtUpgrade then
      error "unexpected CompUpgrade";
    endif;
    if rt[s][line].upgradeHasData then
      Deliver(s, line, CacheM, rt[s][line].upgradeData);
    elsif cache[s][line].state = CacheS then
      cache[s][line].state := CacheM;
    else
      error "CompUpgrade with no valid copy at the socket";
    endif;
    SendCtl(CompAck, s, h, line, false);
    ClearRt(s, line);

  case WbAck:
    if rt[s][line].kind != RtWriteBack then
      error "unexpected WbAck";
    endif;
    ClearRt(s, line);

  case SnpShared, SnpInv:
    if rt[s][line].snoop != SnoopNone then
      error "second snoop for one line at one socket";
    endif;
    if rt[s][line].kind = RtWriteBack then
      -- answer from the held write-back copy, the home drops the WriteBack as stale
      SendData(SnpRspData, s, h, line, rt[s][line].writeBackData);
      if msg.mtype = SnpInv then
        rt[s][line].pushValid := false;
        undefine rt[s][line].pushData;
      endif;
      return;
    endif;
    if msg.mtype = SnpInv then
      rt[s][line].pushValid := false;
      undefine rt[s][line].pushData;
      if FixUpgradeToRdOwn
         & ((rt[s][line].kind = RtUpgrade & rt[s][line].retried)
            | (rt[s][line].kind = RtRdShared & rt[s][line].upgradeQueued)) then
        rt[s][line].convert := true;
      endif;
      rt[s][line].snoop := SnoopInv;
    else
      rt[s][line].snoop := SnoopShared;
    endif;

  case PushData:
    if rt[s][line].pushValid then
      error "push to a consumer that already holds a pushed copy";
    endif;
    if FixPushDropOnOwnRequest
       & (rt[s][line].kind = RtRdOwn | rt[s][line].kind = RtUpgrade
          | rt[s][line].kind = RtWriteBack
          | (rt[s][line].kind = RtRdShared & rt[s][line].upgradeQueued)) then
      SendCtl(PushAck, s, h, line, false);
    elsif rt[s][line].kind = RtRdShared & !rt[s][line].pushServed then
      -- serve the socket's own read from the push
      Deliver(s, line, CacheS, msg.data);
      rt[s][line].pushServed := true;
      SendCtl(PushAck, s, h, line, true);
    elsif keep then
      rt[s][line].pushValid := true;
      rt[s][line].pushData := msg.data;
      SendCtl(PushAck, s, h, line, true);
    else
      SendCtl(PushAck, s, h, line, false);
    endif;

  else
    error "unexpected message at the requester";
  endswitch;
end;

-- Retry marks the request, CreditGrant resends the oldest retried one
procedure RequesterControl(s: Socket; msg: CtlMsg);
var line: PoolLine;
var n: RetryCount;
begin
  n := retryOrder[s].count;
  if !msg.grant then
    line := msg.line;
    if line = NumLines then
      if otherRt[s] != OtherRetrySent then
        error "unexpected Retry for the other line";
      endif;
      otherRt[s] := OtherRetried;
    else
      if rt[s][line].kind = RtNone | rt[s][line].retried then
        error "unexpected Retry";
      endif;
      rt[s][line].retried := true;
    endif;
    undefine retryOrder[s].line[n];
    retryOrder[s].line[n] := line;
    retryOrder[s].count := n + 1;
    return;
  endif;
  if n = 0 then
    error "CreditGrant with no retried request";
  endif;
  line := retryOrder[s].line[0];
  for i: RetryIndex do
    if i < n - 1 then
      retryOrder[s].line[i] := retryOrder[s].line[i + 1];
    endif;
  endfor;
  undefine retryOrder[s].line[n - 1];
  retryOrder[s].count := n - 1;
  if line = NumLines then
    assert otherRt[s] = OtherRetried "grant for the other line without its Retry";
    otherRt[s] := OtherSent;
    return;
  endif;
  rt[s][line].retried := false;
  if rt[s][line].kind = RtUpgrade & rt[s][line].convert then
    rt[s][line].kind := RtRdOwn;
    rt[s][line].upgradeHasData := false;
    undefine rt[s][line].upgradeData;
  endif;
  SendRequest(s, line);
end;

-- bridge sends nothing toward the socket while a snoop there is unanswered
function Blocked(line: Line; remote: Socket; mtype: MsgType): boolean;
begin
  if rt[remote][line].snoop != SnoopNone then
    switch mtype
    case DataS, DataM, CompUpgrade, PushData:
      return true;
    endswitch;
  endif;
  return false;
end;

-- network

ruleset keep: boolean; line: Line; remote: Socket; mtype: MsgType do
  rule "receive"
    net[line][remote][mtype].valid & (keep | mtype = PushData)
    & !Blocked(line, remote, mtype)
  ==>
  var msg: Message;
  begin
    undefine msg;
    msg.mtype := mtype;
    msg.line := line;
    msg.flag := net[line][remote][mtype].flag;
    if !isundefined(net[line][remote][mtype].data) then
      msg.data := net[line][remote][mtype].data;
    endif;
    if ToHome(mtype) then
      msg.src := remote;
      msg.dst := HomeOf(line);
    else
      msg.src := HomeOf(line);
      msg.dst := remote;
    endif;
    undefine net[line][remote][mtype];
    net[line][remote][mtype].valid := false;
    if ToHome(mtype) then
      HomeReceive(msg);
    else
      RequesterReceive(msg, keep);
    endif;
  end;
end;

ruleset s: Socket do
  rule "receive Retry or CreditGrant"
    ctl[s].count > 0
  ==>
  var msg: CtlMsg;
  begin
    msg := ctl[s].entry[0];
    for i: CtlIndex do
      if i < CtlMax - 1 then
        ctl[s].entry[i] := ctl[s].entry[i + 1];
      endif;
    endfor;
    undefine ctl[s].entry[CtlMax - 1];
    ctl[s].count := ctl[s].count - 1;
    RequesterControl(s, msg);
  end;
end;

-- The other line's requests hold entries for as long as they like and give
-- them back at any time. Its transactions need no further entry to finish,
-- so every entry it holds comes back, as in the tracker. Its consults,
-- pushes and back-invalidations are left out, because they only take
-- entries for a while, which its requests already do, and line 0's push and
-- victim rules fire at free times anyway.

-- a freed shared entry held for one owed source, sent CreditGrant
ruleset s: Socket do
  rule "grant a freed entry"
    pool.grantDue > 0 & pool.owed[s] > 0
  ==>
  begin
    pool.grantDue := pool.grantDue - 1;
    pool.owed[s] := pool.owed[s] - 1;
    pool.reserved[s] := pool.reserved[s] + 1;
    SendPoolCtl(s, true, 0);
  end;
end;

ruleset s: Socket do
  rule "other line request"
    OtherLine & !draining & IsRemote(s, 0) & otherRt[s] = OtherIdle
  ==>
  begin
    otherRt[s] := OtherSent;
  end;

  rule "other line request reaches the home"
    otherRt[s] = OtherSent
  ==>
  begin
    if pool.reserved[s] > 0 then
      pool.reserved[s] := pool.reserved[s] - 1;
      otherRt[s] := OtherHeld;
    elsif pool.sharedFree > 0 then
      pool.sharedFree := pool.sharedFree - 1;
      otherRt[s] := OtherHeld;
    else
      assert pool.owed[s] < 2 "owed count overflow";
      pool.owed[s] := pool.owed[s] + 1;
      otherRt[s] := OtherRetrySent;
      SendPoolCtl(s, false, NumLines);
    endif;
  end;

  rule "other line transaction done"
    otherRt[s] = OtherHeld
  ==>
  begin
    otherRt[s] := OtherIdle;
    FreeShared();
  end;
end;

-- home tracker

-- The directory arms a push when it grants ownership, with any remote reader
-- but the writer, or leaves the line unarmed. The unarmed choice takes the
-- home as its reader only, so that it is one rule.
ruleset line: Line; arm: boolean; reader: Socket do
  rule "home start"
    ht[line].count > 0 & ht[line].phase = PhaseNew
    & (arm -> ArmAllowed(line, reader)) & (!arm -> reader = HomeOf(line))
  ==>
  begin
    Start(line, arm, reader);
  end;
end;

ruleset line: Line do
  rule "home complete"
    ht[line].count > 0 & ht[line].phase = PhaseSnoop & PendingEmpty(line)
  ==>
  begin
    Complete(line);
  end;
end;

-- directory victim

ruleset line: Line do
  rule "victim from another line of the set"
    VictimOn & !draining &
    dir[line].present & ht[line].count = 0 & !pool.evictBusy
  ==>
  begin
    if !VectorEmpty(line) then
      pool.evictBusy := true;
      Enqueue(line, TxBackInv, HomeOf(line), HomeOf(line), 0, false);
      ht[line].phase := PhaseSnoop;
      SnoopHolders(line, SnpInv, HomeOf(line), false);
    endif;
    undefine dir[line];
    dir[line].present := false;
    undefine push[line];
    push[line].armed := false;
  end;
end;

-- push engine

ruleset line: Line do
  rule "push expiry"
    !draining &
    push[line].armed & !pool.pushBusy
  ==>
  begin
    pool.pushBusy := true;
    Enqueue(line, TxPush, push[line].reader, push[line].writer, 0, false);
    undefine push[line];
    push[line].armed := false;
  end;

  rule "push dropped"
    push[line].armed
  ==>
  begin
    undefine push[line];
    push[line].armed := false;
  end;
end;

-- remote socket and its requester tracker

ruleset s: Socket; line: Line do
  rule "socket read miss"
    !draining &
    IsRemote(s, line) & cache[s][line].state = CacheI & rt[s][line].kind = RtNone
  ==>
  begin
    if rt[s][line].pushValid & rt[s][line].snoop = SnoopNone then
      Deliver(s, line, CacheS, rt[s][line].pushData);
    else
      rt[s][line].kind := RtRdShared;
      rt[s][line].retried := false;
      rt[s][line].pushServed := false;
      rt[s][line].upgradeQueued := false;
      SendRequest(s, line);
    endif;
  end;

  rule "socket write miss"
    RemoteWriteOn & !draining &
    IsRemote(s, line) & cache[s][line].state = CacheI & rt[s][line].kind = RtNone
  ==>
  begin
    rt[s][line].pushValid := false;
    undefine rt[s][line].pushData;
    rt[s][line].kind := RtRdOwn;
    rt[s][line].retried := false;
    SendRequest(s, line);
  end;

  rule "socket upgrade"
    RemoteWriteOn & !draining &
    IsRemote(s, line) & cache[s][line].state = CacheS & rt[s][line].kind = RtNone
  ==>
  begin
    StartUpgrade(s, line, FixUpgradeWhileSnpInvOpen & rt[s][line].snoop = SnoopInv);
  end;

  -- The socket holds the line from a read that a push served, and the
  -- Upgrade waits in the RT until the home's DataS for that read.
  rule "socket upgrade behind a served read"
    RemoteWriteOn & !draining &
    IsRemote(s, line) & cache[s][line].state = CacheS & rt[s][line].kind = RtRdShared
    & rt[s][line].pushServed & !rt[s][line].upgradeQueued
  ==>
  begin
    rt[s][line].upgradeQueued := true;
    rt[s][line].convert := FixUpgradeWhileSnpInvOpen & rt[s][line].snoop = SnoopInv;
  end;

  rule "socket write-back"
    !draining &
    IsRemote(s, line) & cache[s][line].state = CacheM & rt[s][line].kind = RtNone
  ==>
  begin
    rt[s][line].kind := RtWriteBack;
    rt[s][line].retried := false;
    rt[s][line].writeBackData := cache[s][line].data;
    undefine cache[s][line];
    cache[s][line].state := CacheI;
    SendRequest(s, line);
  end;

  rule "socket evicts a shared copy"
    !draining &
    IsRemote(s, line) & cache[s][line].state = CacheS & rt[s][line].kind = RtNone
  ==>
  begin
    undefine cache[s][line];
    cache[s][line].state := CacheI;
  end;

  rule "requester drops a pushed copy"
    !draining &
    IsRemote(s, line) & rt[s][line].pushValid
  ==>
  begin
    rt[s][line].pushValid := false;
    undefine rt[s][line].pushData;
  end;

  rule "socket answers a snoop"
    IsRemote(s, line) & rt[s][line].snoop != SnoopNone
  ==>
  var hasData: boolean;
  var data: Value;
  var shared: boolean;
  begin
    hasData := cache[s][line].state = CacheM;
    if hasData then
      data := cache[s][line].data;
    endif;
    if rt[s][line].snoop = SnoopShared & cache[s][line].state != CacheI then
      cache[s][line].state := CacheS;
    else
      undefine cache[s][line];
      cache[s][line].state := CacheI;
    endif;
    shared := cache[s][line].state = CacheS | rt[s][line].pushValid;
    rt[s][line].snoop := SnoopNone;

    if !hasData & FixSnoopFromWriteBack & rt[s][line].kind = RtWriteBack then
      -- the socket gave up the line through a WriteBack the tracker accepted meanwhile
      hasData := true;
      data := rt[s][line].writeBackData;
      shared := false;
    endif;
    if hasData then
      Send(SnpRspData, s, HomeOf(line), line, data, true, shared);
    else
      SendCtl(SnpRsp, s, HomeOf(line), line, shared);
    endif;
  end;
end;

-- socket writes

ruleset s: Socket; line: Line do
  rule "socket write"
    !draining &
    cache[s][line].state = CacheM | cache[s][line].state = CacheE
  ==>
  begin
    cache[s][line].state := CacheM;
    cache[s][line].data := 1 - cache[s][line].data;
    lastWrite[line] := cache[s][line].data;
  end;
end;

-- home socket and its on-die home

ruleset line: Line do
  rule "local read miss"
    LocalOn & !draining &
    cache[HomeOf(line)][line].state = CacheI & !localWait[line]
    & pool.sharedFree > 0
  ==>
  begin
    pool.sharedFree := pool.sharedFree - 1;
    localWait[line] := true;
    Enqueue(line, TxConsultShared, HomeOf(line), HomeOf(line), 0, false);
  end;

  rule "local ownership request"
    LocalOn & !draining &
    (cache[HomeOf(line)][line].state = CacheI | cache[HomeOf(line)][line].state = CacheS)
    & !localWait[line] & pool.sharedFree > 0
  ==>
  begin
    pool.sharedFree := pool.sharedFree - 1;
    localWait[line] := true;
    Enqueue(line, TxConsultOwn, HomeOf(line), HomeOf(line), 0, false);
  end;

  rule "local eviction"
    LocalOn & !draining &
    cache[HomeOf(line)][line].state != CacheI & !localWait[line]
  ==>
  begin
    if cache[HomeOf(line)][line].state = CacheM then
      memory[line] := cache[HomeOf(line)][line].data;
    endif;
    undefine cache[HomeOf(line)][line];
    cache[HomeOf(line)][line].state := CacheI;
  end;
end;

ruleset h: Socket do
startstate
begin
  home := h;
  for line: Line do
    for s: Socket do
      for m: MsgType do
        undefine net[line][s][m];
        net[line][s][m].valid := false;
      endfor;
    endfor;
  endfor;
  for s: Socket do
    for line: Line do
      undefine cache[s][line];
      cache[s][line].state := CacheI;
      undefine rt[s][line];
      rt[s][line].kind := RtNone;
      rt[s][line].snoop := SnoopNone;
      rt[s][line].pushValid := false;
    endfor;
  endfor;
  for line: Line do
    undefine ht[line];
    ht[line].count := 0;
    ht[line].phase := PhaseNew;
    for s: Socket do
      ht[line].pending[s] := false;
    endfor;
    ht[line].hasData := false;
    undefine dir[line];
    dir[line].present := false;
    undefine push[line];
    push[line].armed := false;
    memory[line] := 0;
    lastWrite[line] := 0;
    localWait[line] := false;
  endfor;
  undefine pool;
  pool.sharedFree := SharedPool;
  for s: Socket do
    pool.owed[s] := 0;
    pool.reserved[s] := 0;
    undefine ctl[s];
    ctl[s].count := 0;
    undefine retryOrder[s];
    retryOrder[s].count := 0;
    otherRt[s] := OtherIdle;
  endfor;
  pool.grantDue := 0;
  pool.pushBusy := false;
  pool.evictBusy := false;
  draining := false;
end;
end;

-- properties

function Holds(s: Socket; line: Line): boolean;
begin
  return cache[s][line].state != CacheI | (IsRemote(s, line) & rt[s][line].pushValid);
end;

invariant "one writer or many readers"
  forall line: Line do
    forall s: Socket do
      (cache[s][line].state = CacheM | cache[s][line].state = CacheE)
      -> forall o: Socket do o = s | !Holds(o, line) endforall
         & !(IsRemote(s, line) & rt[s][line].pushValid)
    endforall
  endforall;

invariant "every copy holds the last written value"
  forall line: Line do
    forall s: Socket do
      (cache[s][line].state != CacheI -> cache[s][line].data = lastWrite[line])
      & (IsRemote(s, line) & rt[s][line].pushValid -> rt[s][line].pushData = lastWrite[line])
    endforall
  endforall;

invariant "presence vector covers every remote holder"
  forall line: Line do
    forall s: Socket do
      (IsRemote(s, line) & Holds(s, line))
      -> ((dir[line].present & dir[line].vector[s])
          | (ht[line].count > 0 & ht[line].queue[0].kind = TxBackInv & ht[line].pending[s]))
    endforall
  endforall;

invariant "a remote writer is the recorded owner"
  forall line: Line do
    forall s: Socket do
      (IsRemote(s, line) & cache[s][line].state = CacheM)
      -> ((dir[line].present & dir[line].owned & dir[line].vector[s])
          | (ht[line].count > 0 & ht[line].queue[0].kind = TxBackInv & ht[line].pending[s]))
    endforall
  endforall;

function Quiet(): boolean;
begin
  if pool.grantDue != 0 then
    return false;
  endif;
  for s: Socket do
    if ctl[s].count != 0 | otherRt[s] != OtherIdle then
      return false;
    endif;
  endfor;
  for line: Line do
    if ht[line].count != 0 then
      return false;
    endif;
    for s: Socket do
      if rt[s][line].kind != RtNone | rt[s][line].snoop != SnoopNone then
        return false;
      endif;
      for m: MsgType do
        if net[line][s][m].valid then
          return false;
        endif;
      endfor;
    endfor;
  endfor;
  return true;
end;

-- Deadlock check. Once draining starts no new work enters, so a draining state
-- with nothing enabled and work still in flight is reported as a deadlock.
rule "start draining"
  !draining
==>
begin
  draining := true;
end;

rule "drained"
  draining & Quiet()
==>
begin
  draining := true;
end;
