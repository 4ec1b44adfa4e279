-- Cross-socket coherence protocol with data poison, viral instances and a
-- failed link, message level

const
  NumSockets: 3;
  NumLines: 1;
  QueueMax: 5;
  SharedPool: 1;
  CtlMax: 4;

  -- pushes, back-invalidations and consults
  PushOn: true;
  VictimOn: true;
  LocalOn: true;

  -- RdOwn and Upgrade from the requesters, and so their write-backs
  RemoteWriteOn: true;

  -- settled fixes, switched off one at a time by the failure runs
  FixSnoopFromWriteBack: true;
  FixUpgradeToRdOwn: true;
  FixPushDropOnOwnRequest: true;

  -- a socket's M copy may go bad, and one link may fail in traffic
  PoisonOn: true;
  FailOn: true;

  -- requests, WriteBacks and upgrades that the sockets may start after the
  -- failure
  AfterFailure: 1;

  -- containment fixes, switched off one at a time by the failure runs.
  -- FixPoisonedDowngrade completes a push's downgrade whose data is poisoned
  -- and holds back only the PushData. FixDropPoisonedPush has the RT drop a
  -- poisoned PushData. FixQuietAfterGrant keeps a home entry that has sent its
  -- grant from answering at its timeout. FixTimeoutPoisonsOwner has a home
  -- entry that times out with an owner snoop unanswered poison memory and clear
  -- the owner. FixViralAnswerPoisons has the home take a viral owner's answer
  -- without data as lost data.
  FixPoisonedDowngrade: true;
  FixDropPoisonedPush: true;
  FixQuietAfterGrant: true;
  FixTimeoutPoisonsOwner: true;
  FixViralAnswerPoisons: true;

  -- Two proposed rules that the design does not have yet. A request from
  -- the recorded owner itself means that its WriteBack was lost, so the home
  -- serves the line as poisoned. After a timeout the vector can still name a
  -- requester whose copy is gone, so a viral home answers every Upgrade with
  -- DataM.
  FixOwnerRequestPoisons: true;
  FixViralUpgradeData: true;

  -- A home entry that times out while its snoops, their answers or its grant
  -- are still on their way frees the line, and they reach a later
  -- transaction. No rule covers this yet, so an entry only times out once
  -- what it waits for is lost.
  LateMessages: false;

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
    CompUpgrade, WbAck, Retry, CreditGrant, ErrRsp,
    DataS, DataM, SnpRspData, WriteBack, PushData
  };

  -- Poisoned data has no value of its own and is kept as 0. old marks a
  -- message of a home entry retired by its timeout, and viral the VIRAL
  -- header bit of a snoop answer without data.
  Message: record
    mtype: MsgType;
    src: Socket;
    dst: Socket;
    line: Line;
    data: Value;
    poison: boolean;
    flag: boolean;
    old: boolean;
    viral: boolean;
  end;

  Slot: record
    valid: boolean;
    data: Value;
    poison: boolean;
    flag: boolean;
    old: boolean;
    viral: boolean;
  end;

  CacheLine: record
    state: CacheState;
    data: Value;
    poison: boolean;
  end;

  RtKind: enum { RtNone, RtRdShared, RtRdOwn, RtUpgrade, RtWriteBack };
  SnoopKind: enum { SnoopNone, SnoopShared, SnoopInv };

  RtEntry: record
    kind: RtKind;
    retried: boolean;
    convert: boolean;
    pushServed: boolean;
    upgradeHasData: boolean;
    upgradeData: Value;
    writeBackData: Value;
    writeBackPoison: boolean;
    snoop: SnoopKind;
    snoopOld: boolean;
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
    poison: boolean;
  end;

  Phase: enum { PhaseNew, PhaseSnoop, PhaseAck };

  HomeTracker: record
    queue: array [QueueIndex] of Transaction;
    count: QueueCount;
    phase: Phase;
    pending: array [Socket] of boolean;
    hasData: boolean;
    snoopData: Value;
    snoopPoison: boolean;
    victimOwner: boolean;
    owner: Socket;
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
  dir: array [Line] of DirEntry;
  push: array [Line] of PushSlot;
  memory: array [Line] of Value;
  memoryPoison: array [Line] of boolean;
  localWait: array [Line] of boolean;
  lastWrite: array [Line] of Value;
  draining: boolean;
  home: Socket;
  -- viral instances, and whether the link has failed
  viral: array [Socket] of boolean;
  failed: boolean;
  afterBudget: 0..AfterFailure;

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

-- One slot per line, remote socket and message type, delivered in any
-- order. A viral sender poisons its data and marks its messages. A message
-- of a retired entry that meets a newer one of its type is lost, which the
-- slot cannot hold.
procedure Send(mtype: MsgType; src: Socket; dst: Socket; line: Line;
               data: Value; hasData: boolean; poison: boolean; flag: boolean);
var remote: Socket;
begin
  if ToHome(mtype) then
    remote := src;
  else
    remote := dst;
  endif;
  assert !net[line][remote][mtype].valid | net[line][remote][mtype].old
    "two messages of one type in flight";
  undefine net[line][remote][mtype];
  net[line][remote][mtype].valid := true;
  net[line][remote][mtype].flag := flag;
  net[line][remote][mtype].old := false;
  if hasData then
    net[line][remote][mtype].poison := poison | viral[src];
    if poison | viral[src] then
      net[line][remote][mtype].data := 0;
    else
      net[line][remote][mtype].data := data;
    endif;
  endif;
  if mtype = SnpRsp then
    net[line][remote][mtype].viral := viral[src];
  endif;
end;

procedure SendCtl(mtype: MsgType; src: Socket; dst: Socket; line: Line; flag: boolean);
begin
  Send(mtype, src, dst, line, 0, false, false, flag);
end;

procedure SendData(mtype: MsgType; src: Socket; dst: Socket; line: Line; data: Value;
                   poison: boolean);
begin
  Send(mtype, src, dst, line, data, true, poison, false);
end;

-- a write to memory through the bridge, poisoned by a viral home
procedure WriteMemory(line: Line; data: Value; poison: boolean);
begin
  memoryPoison[line] := poison | viral[HomeOf(line)];
  if memoryPoison[line] then
    memory[line] := 0;
  else
    memory[line] := data;
  endif;
end;

procedure ForgetRetry(s: Socket; line: Line);
var n: RetryCount;
var found: boolean;
begin
  n := retryOrder[s].count;
  found := false;
  for i: RetryIndex do
    if i < n then
      if found then
        retryOrder[s].line[i - 1] := retryOrder[s].line[i];
      elsif retryOrder[s].line[i] = line then
        found := true;
      endif;
    endif;
  endfor;
  if found then
    undefine retryOrder[s].line[n - 1];
    retryOrder[s].count := n - 1;
  endif;
end;

procedure ClearRt(s: Socket; line: Line);
var keepValid: boolean;
var keepData: Value;
var keepSnoop: SnoopKind;
var keepOld: boolean;
begin
  -- a late grant can end a retried entry after a failure
  if rt[s][line].retried then
    ForgetRetry(s, line);
  endif;

  -- the push buffer and a snoop at the socket outlive the transaction
  keepValid := rt[s][line].pushValid;
  if keepValid then
    keepData := rt[s][line].pushData;
  endif;
  keepSnoop := rt[s][line].snoop;
  keepOld := rt[s][line].snoopOld;
  undefine rt[s][line];
  rt[s][line].kind := RtNone;
  rt[s][line].snoop := keepSnoop;
  rt[s][line].snoopOld := keepOld;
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
                  data: Value; poison: boolean; hasData: boolean);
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
    ht[line].queue[n].poison := poison;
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
  undefine ht[line].snoopPoison;
  ht[line].victimOwner := false;
  undefine ht[line].owner;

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

procedure Snoop(line: Line; mtype: MsgType; s: Socket);
begin
  ht[line].pending[s] := true;
  SendCtl(mtype, HomeOf(line), s, line, false);
end;

-- An unanswered snoop of the recorded owner. A back-invalidation keeps the
-- owner of the entry it evicted.
function OwnerSnooped(line: Line; s: Socket): boolean;
begin
  if !ht[line].pending[s] then
    return false;
  endif;
  if ht[line].queue[0].kind = TxBackInv then
    return ht[line].victimOwner & ht[line].owner = s;
  endif;
  return RemoteOwner(line) & dir[line].vector[s];
end;

procedure SnoopHolders(line: Line; mtype: MsgType; skip: Socket; skipValid: boolean);
begin
  if dir[line].present then
    for s: Socket do
      if dir[line].vector[s] & !(skipValid & s = skip) then
        Snoop(line, mtype, s);
      endif;
    endfor;
  endif;
end;

-- m_req toward the on-die home, served at once (socket rule 2)
procedure LocalRead(line: Line; invalidate: boolean; var v: Value; var p: boolean);
var h: Socket;
begin
  h := HomeOf(line);
  if cache[h][line].state = CacheM then
    memory[line] := cache[h][line].data;
    memoryPoison[line] := cache[h][line].poison;
  endif;
  if invalidate then
    undefine cache[h][line];
    cache[h][line].state := CacheI;
  elsif cache[h][line].state != CacheI then
    cache[h][line].state := CacheS;
  endif;
  v := memory[line];
  p := memoryPoison[line];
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
  return PushOn & !draining & !viral[HomeOf(line)] & IsGrant(ht[line].queue[0].kind)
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

  if (t.kind = TxRdShared | t.kind = TxRdOwn | t.kind = TxUpgrade)
     & FixOwnerRequestPoisons & RemoteOwner(line) & dir[line].vector[t.source] then
    ht[line].hasData := true;
    ht[line].snoopData := 0;
    ht[line].snoopPoison := true;
  endif;

  switch t.kind
  case TxRdShared, TxConsultShared:
    if RemoteOwner(line) then
      for s: Socket do
        if dir[line].vector[s] & s != t.source then
          Snoop(line, SnpShared, s);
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
      Snoop(line, SnpShared, t.writer);
    endif;
  case TxWriteBack:
    if RemoteOwner(line) & dir[line].vector[t.source] then
      WriteMemory(line, t.data, t.poison);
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

-- a copy at a socket, with no value when poisoned
procedure Fill(s: Socket; line: Line; data: Value; poison: boolean);
begin
  cache[s][line].poison := poison;
  if poison then
    cache[s][line].data := 0;
  else
    cache[s][line].data := data;
  endif;
end;

-- every snoop answered
procedure Complete(line: Line);
var t: Transaction;
var h: Socket;
var v: Value;
var p: boolean;
begin
  t := ht[line].queue[0];
  h := HomeOf(line);
  switch t.kind
  case TxRdShared:
    if ht[line].hasData then
      WriteMemory(line, ht[line].snoopData, ht[line].snoopPoison);
      v := ht[line].snoopData;
      p := ht[line].snoopPoison;
    else
      LocalRead(line, false, v, p);
    endif;
    DirAllocate(line);
    dir[line].owned := false;
    dir[line].vector[t.source] := true;
    SendData(DataS, h, t.source, line, v, p);
    ht[line].phase := PhaseAck;

  case TxRdOwn, TxUpgrade:
    DirAllocate(line);
    if t.kind = TxUpgrade & dir[line].vector[t.source] & !ht[line].hasData
       & !(FixViralUpgradeData & viral[h]) then
      LocalRead(line, true, v, p);
      SendCtl(CompUpgrade, h, t.source, line, false);
    else
      if ht[line].hasData then
        v := ht[line].snoopData;
        p := ht[line].snoopPoison;
      else
        LocalRead(line, true, v, p);
      endif;
      SendData(DataM, h, t.source, line, v, p);
    endif;
    for s: Socket do
      dir[line].vector[s] := (s = t.source);
    endfor;
    dir[line].owned := true;
    ht[line].phase := PhaseAck;

  case TxConsultShared:
    -- recovered data reaches the socket on m_dat
    if ht[line].hasData then
      WriteMemory(line, ht[line].snoopData, ht[line].snoopPoison);
      Fill(h, line, ht[line].snoopData, ht[line].snoopPoison | viral[h]);
    else
      Fill(h, line, memory[line], memoryPoison[line]);
    endif;
    if dir[line].present then
      dir[line].owned := false;
    endif;
    if VectorEmpty(line) then
      cache[h][line].state := CacheE;
    else
      cache[h][line].state := CacheS;
    endif;
    localWait[line] := false;
    Finish(line);

  case TxConsultOwn:
    if ht[line].hasData then
      Fill(h, line, ht[line].snoopData, ht[line].snoopPoison | viral[h]);
    elsif cache[h][line].state = CacheI then
      Fill(h, line, memory[line], memoryPoison[line]);
    endif;
    cache[h][line].state := CacheM;
    if dir[line].present then
      dir[line].owned := false;
    endif;
    localWait[line] := false;
    Finish(line);

  case TxPush:
    if ht[line].hasData then
      v := ht[line].snoopData;
      p := ht[line].snoopPoison;
    elsif t.writer = h then
      LocalRead(line, false, v, p);
    else
      v := memory[line];
      p := memoryPoison[line];
    endif;
    if p then
      -- A poisoned line is never pushed. Only the PushData and the
      -- consumer's bit are held back, and the downgrade completes.
      if ht[line].hasData & FixPoisonedDowngrade then
        WriteMemory(line, v, p);
      elsif ht[line].hasData then
        -- cancelled like a push that fails its directory check
        dir[line].owned := true;
        dir[line].vector[t.writer] := true;
      endif;
      Finish(line);
    else
      if ht[line].hasData then
        WriteMemory(line, v, p);
      endif;
      DirAllocate(line);
      dir[line].owned := false;
      dir[line].vector[t.source] := true;
      SendData(PushData, h, t.source, line, v, p);
      ht[line].phase := PhaseAck;
    endif;

  case TxBackInv:
    if ht[line].hasData then
      WriteMemory(line, ht[line].snoopData, ht[line].snoopPoison);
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
var ownerAnswer: boolean;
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
      -- Retried requests of timed-out entries still count, and the model's
      -- count stops at its top after a failure.
      assert pool.owed[r] < 2 | failed "owed count overflow";
      if pool.owed[r] < 2 then
        pool.owed[r] := pool.owed[r] + 1;
      endif;
      SendPoolCtl(r, false, line);
      return;
    endif;
    if msg.mtype = WriteBack then
      Enqueue(line, kind, r, r, msg.data, msg.poison, true);
    else
      Enqueue(line, kind, r, r, 0, false, false);
    endif;

  case SnpRsp, SnpRspData:
    if ht[line].count = 0 | ht[line].phase != PhaseSnoop | !ht[line].pending[r] then
      error "unexpected snoop response";
    endif;
    ownerAnswer := OwnerSnooped(line, r);
    ht[line].pending[r] := false;
    if msg.mtype = SnpRspData then
      assert !ht[line].hasData | failed "two dirty copies";
      if !(ht[line].hasData & msg.poison) then
        ht[line].hasData := true;
        ht[line].snoopData := msg.data;
        ht[line].snoopPoison := msg.poison;
      endif;
    elsif FixViralAnswerPoisons & msg.viral & ownerAnswer then
      -- a viral owner may have lost a WriteBack after its own timeout
      ht[line].hasData := true;
      ht[line].snoopData := 0;
      ht[line].snoopPoison := true;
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

-- data to the socket on m_dat, poisoned by a viral RT
procedure Deliver(s: Socket; line: Line; state: CacheState; data: Value; poison: boolean);
begin
  cache[s][line].state := state;
  Fill(s, line, data, poison | viral[s]);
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
    SendData(WriteBack, s, HomeOf(line), line, e.writeBackData, e.writeBackPoison);
  endswitch;
end;

-- An entry that ends without its answer, at its own timeout or at an
-- ErrRsp. The socket gets REQ_ERROR, and write-back data is dropped.
procedure EndWithError(s: Socket; line: Line);
begin
  ClearRt(s, line);
end;

procedure RequesterReceive(msg: Message; keep: boolean);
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
      if failed then return; endif;
      error "unexpected DataS";
    endif;
    if !rt[s][line].pushServed then
      Deliver(s, line, CacheS, msg.data, msg.poison);
    endif;
    if !msg.old then
      SendCtl(CompAck, s, h, line, false);
    endif;
    ClearRt(s, line);

  case DataM:
    if rt[s][line].kind != RtRdOwn & rt[s][line].kind != RtUpgrade then
      if failed then return; endif;
      error "unexpected DataM";
    endif;
    Deliver(s, line, CacheM, msg.data, msg.poison);
    if !msg.old then
      SendCtl(CompAck, s, h, line, false);
    endif;
    ClearRt(s, line);

  case CompUpgrade:
    if rt[s][line].kind != RtUpgrade then
      if failed then return; endif;
      error "unexpected CompUpgrade";
    endif;
    if rt[s][line].upgradeHasData then
      Deliver(s, line, CacheM, rt[s][line].upgradeData, false);
    elsif cache[s][line].state = CacheS then
      cache[s][line].state := CacheM;
    else
      error "CompUpgrade with no valid copy at the socket";
    endif;
    if !msg.old then
      SendCtl(CompAck, s, h, line, false);
    endif;
    ClearRt(s, line);

  case WbAck:
    if rt[s][line].kind != RtWriteBack then
      if failed then return; endif;
      error "unexpected WbAck";
    endif;
    ClearRt(s, line);

  case ErrRsp:
    if rt[s][line].kind = RtNone then
      return;
    endif;
    EndWithError(s, line);

  case SnpShared, SnpInv:
    if rt[s][line].snoop != SnoopNone then
      error "second snoop for one line at one socket";
    endif;
    if rt[s][line].kind = RtWriteBack then
      -- answer from the held write-back copy, the home drops the WriteBack as stale
      if !msg.old then
        SendData(SnpRspData, s, h, line, rt[s][line].writeBackData,
                 rt[s][line].writeBackPoison);
      endif;
      if msg.mtype = SnpInv then
        rt[s][line].pushValid := false;
        undefine rt[s][line].pushData;
      endif;
      return;
    endif;
    rt[s][line].snoopOld := msg.old;
    if msg.mtype = SnpInv then
      rt[s][line].pushValid := false;
      undefine rt[s][line].pushData;
      if FixUpgradeToRdOwn & rt[s][line].kind = RtUpgrade & rt[s][line].retried then
        rt[s][line].convert := true;
      endif;
      rt[s][line].snoop := SnoopInv;
    else
      rt[s][line].snoop := SnoopShared;
    endif;

  case PushData:
    if rt[s][line].pushValid then
      if failed then
        if !msg.old then
          SendCtl(PushAck, s, h, line, false);
        endif;
        return;
      endif;
      error "push to a consumer that already holds a pushed copy";
    endif;
    if FixPushDropOnOwnRequest
       & (rt[s][line].kind = RtRdOwn | rt[s][line].kind = RtUpgrade
          | rt[s][line].kind = RtWriteBack) then
      if !msg.old then
        SendCtl(PushAck, s, h, line, false);
      endif;
    elsif FixDropPoisonedPush & msg.poison then
      -- a read in flight waits for its own data
      if !msg.old then
        SendCtl(PushAck, s, h, line, false);
      endif;
    elsif rt[s][line].kind = RtRdShared & !rt[s][line].pushServed then
      -- serve the socket's own read from the push
      Deliver(s, line, CacheS, msg.data, msg.poison);
      rt[s][line].pushServed := true;
      if !msg.old then
        SendCtl(PushAck, s, h, line, true);
      endif;
    elsif keep then
      -- The buffer keeps no poison bit, so a poisoned line is kept as wrong
      -- data.
      rt[s][line].pushValid := true;
      if msg.poison then
        rt[s][line].pushData := 1 - lastWrite[line];
      else
        rt[s][line].pushData := msg.data;
      endif;
      if !msg.old then
        SendCtl(PushAck, s, h, line, true);
      endif;
    elsif !msg.old then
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
    if rt[s][line].kind = RtNone | rt[s][line].retried then
      if failed then return; endif;
      error "unexpected Retry";
    endif;
    rt[s][line].retried := true;
    undefine retryOrder[s].line[n];
    retryOrder[s].line[n] := line;
    retryOrder[s].count := n + 1;
    return;
  endif;
  if n = 0 then
    -- the held entry serves the socket's next request
    if failed then return; endif;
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
  rt[s][line].retried := false;
  if rt[s][line].kind = RtUpgrade & rt[s][line].convert then
    rt[s][line].kind := RtRdOwn;
    rt[s][line].upgradeHasData := false;
    undefine rt[s][line].upgradeData;
  endif;
  SendRequest(s, line);
end;

-- Bridge sends nothing toward the socket while a snoop there is unanswered.
-- After a failure a snoop of a retired entry may still be there when the
-- next entry snoops, and the second waits for it.
function Blocked(line: Line; remote: Socket; mtype: MsgType): boolean;
begin
  if rt[remote][line].snoop != SnoopNone then
    switch mtype
    case DataS, DataM, CompUpgrade, PushData:
      return true;
    case SnpShared, SnpInv:
      return failed;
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
    msg.old := net[line][remote][mtype].old;
    if !isundefined(net[line][remote][mtype].data) then
      msg.data := net[line][remote][mtype].data;
      msg.poison := net[line][remote][mtype].poison;
    endif;
    if !isundefined(net[line][remote][mtype].viral) then
      msg.viral := net[line][remote][mtype].viral;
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
      Enqueue(line, TxBackInv, HomeOf(line), HomeOf(line), 0, false, false);
      ht[line].phase := PhaseSnoop;
      ht[line].victimOwner := RemoteOwner(line);
      for s: Socket do
        if RemoteOwner(line) & dir[line].vector[s] then
          ht[line].owner := s;
        endif;
      endfor;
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
    !draining & !viral[HomeOf(line)] &
    push[line].armed & !pool.pushBusy
  ==>
  begin
    pool.pushBusy := true;
    Enqueue(line, TxPush, push[line].reader, push[line].writer, 0, false, false);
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

-- A request of a timed-out entry, its Retry or CreditGrant, or its grant or
-- WbAck may still be on its way. The socket starts nothing new on the line
-- until they have arrived, because the network holds one message of each
-- type and a late Retry would be taken for the new request's. Only a late
-- ErrRsp can meet the new request.
function RequestInFlight(s: Socket; line: Line): boolean;
begin
  return net[line][s][RdShared].valid | net[line][s][RdOwn].valid
         | net[line][s][Upgrade].valid | net[line][s][WriteBack].valid
         | net[line][s][DataS].valid | net[line][s][DataM].valid
         | net[line][s][CompUpgrade].valid | net[line][s][WbAck].valid
         | ctl[s].count > 0;
end;

ruleset s: Socket; line: Line do
  rule "socket read miss"
    !draining &
    IsRemote(s, line) & cache[s][line].state = CacheI & rt[s][line].kind = RtNone
    & !RequestInFlight(s, line) & (failed -> afterBudget > 0)
  ==>
  begin
    if failed then
      afterBudget := afterBudget - 1;
    endif;
    if rt[s][line].pushValid & rt[s][line].snoop = SnoopNone then
      Deliver(s, line, CacheS, rt[s][line].pushData, false);
    else
      rt[s][line].kind := RtRdShared;
      rt[s][line].retried := false;
      rt[s][line].pushServed := false;
      SendRequest(s, line);
    endif;
  end;

  rule "socket write miss"
    RemoteWriteOn & !draining &
    IsRemote(s, line) & cache[s][line].state = CacheI & rt[s][line].kind = RtNone
    & !RequestInFlight(s, line) & (failed -> afterBudget > 0)
  ==>
  begin
    if failed then
      afterBudget := afterBudget - 1;
    endif;
    rt[s][line].pushValid := false;
    undefine rt[s][line].pushData;
    rt[s][line].kind := RtRdOwn;
    rt[s][line].retried := false;
    SendRequest(s, line);
  end;

  rule "socket upgrade"
    RemoteWriteOn & !draining &
    IsRemote(s, line) & cache[s][line].state = CacheS & rt[s][line].kind = RtNone
    & !RequestInFlight(s, line) & (failed -> afterBudget > 0)
  ==>
  begin
    if failed then
      afterBudget := afterBudget - 1;
    endif;
    rt[s][line].kind := RtUpgrade;
    rt[s][line].retried := false;
    rt[s][line].convert := false;
    rt[s][line].upgradeHasData := rt[s][line].pushValid;
    if rt[s][line].pushValid then
      rt[s][line].upgradeData := rt[s][line].pushData;
      rt[s][line].pushValid := false;
      undefine rt[s][line].pushData;
    endif;
    SendRequest(s, line);
  end;

  rule "socket write-back"
    !draining &
    IsRemote(s, line) & cache[s][line].state = CacheM & rt[s][line].kind = RtNone
    & !RequestInFlight(s, line) & (failed -> afterBudget > 0)
  ==>
  begin
    if failed then
      afterBudget := afterBudget - 1;
    endif;
    rt[s][line].kind := RtWriteBack;
    rt[s][line].retried := false;
    rt[s][line].writeBackData := cache[s][line].data;
    rt[s][line].writeBackPoison := cache[s][line].poison;
    undefine cache[s][line];
    cache[s][line].state := CacheI;
    SendRequest(s, line);
  end;

  rule "socket evicts a shared copy"
    !failed & !draining &
    IsRemote(s, line) & cache[s][line].state = CacheS & rt[s][line].kind = RtNone
  ==>
  begin
    undefine cache[s][line];
    cache[s][line].state := CacheI;
  end;

  rule "requester drops a pushed copy"
    !failed & !draining &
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
  var poison: boolean;
  var shared: boolean;
  var old: boolean;
  begin
    hasData := cache[s][line].state = CacheM;
    if hasData then
      data := cache[s][line].data;
      poison := cache[s][line].poison;
    endif;
    if rt[s][line].snoop = SnoopShared & cache[s][line].state != CacheI then
      cache[s][line].state := CacheS;
    else
      undefine cache[s][line];
      cache[s][line].state := CacheI;
    endif;
    shared := cache[s][line].state = CacheS | rt[s][line].pushValid;
    old := rt[s][line].snoopOld;
    rt[s][line].snoop := SnoopNone;
    rt[s][line].snoopOld := false;

    if !hasData & FixSnoopFromWriteBack & rt[s][line].kind = RtWriteBack then
      -- the socket gave up the line through a WriteBack the tracker accepted meanwhile
      hasData := true;
      data := rt[s][line].writeBackData;
      poison := rt[s][line].writeBackPoison;
      shared := false;
    endif;
    -- the answer to a retired entry is dropped at the home
    if old then
      return;
    endif;
    if hasData then
      Send(SnpRspData, s, HomeOf(line), line, data, true, poison, shared);
    else
      SendCtl(SnpRsp, s, HomeOf(line), line, shared);
    endif;
  end;
end;

-- socket writes

ruleset s: Socket; line: Line do
  rule "socket write"
    !failed & !draining &
    (cache[s][line].state = CacheM | cache[s][line].state = CacheE)
    & !cache[s][line].poison
  ==>
  begin
    cache[s][line].state := CacheM;
    cache[s][line].data := 1 - cache[s][line].data;
    lastWrite[line] := cache[s][line].data;
  end;

  -- an uncorrectable error in a dirty copy, which the socket keeps poisoned
  rule "socket copy goes bad"
    !failed &
    PoisonOn & !draining &
    cache[s][line].state = CacheM & !cache[s][line].poison
  ==>
  begin
    cache[s][line].poison := true;
    cache[s][line].data := 0;
  end;
end;

-- home socket and its on-die home

ruleset line: Line do
  rule "local read miss"
    LocalOn & !draining &
    cache[HomeOf(line)][line].state = CacheI & !localWait[line]
    & pool.sharedFree > 0 & (failed -> afterBudget > 0)
  ==>
  begin
    if failed then
      afterBudget := afterBudget - 1;
    endif;
    pool.sharedFree := pool.sharedFree - 1;
    localWait[line] := true;
    Enqueue(line, TxConsultShared, HomeOf(line), HomeOf(line), 0, false, false);
  end;

  rule "local ownership request"
    LocalOn & !draining &
    (cache[HomeOf(line)][line].state = CacheI | cache[HomeOf(line)][line].state = CacheS)
    & !localWait[line] & pool.sharedFree > 0
    & (failed -> afterBudget > 0)
  ==>
  begin
    if failed then
      afterBudget := afterBudget - 1;
    endif;
    pool.sharedFree := pool.sharedFree - 1;
    localWait[line] := true;
    Enqueue(line, TxConsultOwn, HomeOf(line), HomeOf(line), 0, false, false);
  end;

  rule "local eviction"
    LocalOn & !failed & !draining &
    cache[HomeOf(line)][line].state != CacheI & !localWait[line]
  ==>
  begin
    if cache[HomeOf(line)][line].state = CacheM then
      memory[line] := cache[HomeOf(line)][line].data;
      memoryPoison[line] := cache[HomeOf(line)][line].poison;
    endif;
    undefine cache[HomeOf(line)][line];
    cache[HomeOf(line)][line].state := CacheI;
  end;
end;

-- failed link and timeouts

procedure GoViral(s: Socket);
begin
  viral[s] := true;
  if s = home then
    for line: Line do
      undefine push[line];
      push[line].armed := false;
    endfor;
  endif;
end;

-- Answers still to come for a retired entry are dropped at the home. The
-- model drops those in flight at once and marks what the entry sent, so that
-- the answers to it are never sent.
procedure Retire(line: Line);
begin
  for s: Socket do
    for m: MsgType do
      if net[line][s][m].valid then
        switch m
        case SnpRsp, SnpRspData, CompAck, PushAck:
          undefine net[line][s][m];
          net[line][s][m].valid := false;
        case SnpShared, SnpInv, DataS, DataM, CompUpgrade, PushData, ErrRsp:
          net[line][s][m].old := true;
        endswitch;
      endif;
    endfor;
    if rt[s][line].snoop != SnoopNone then
      rt[s][line].snoopOld := true;
    endif;
  endfor;
end;

procedure HomeTimeout(line: Line);
var t: Transaction;
var h: Socket;
begin
  t := ht[line].queue[0];
  h := HomeOf(line);
  GoViral(h);
  Retire(line);

  -- data that the entry holds or has lost
  if ht[line].hasData then
    WriteMemory(line, ht[line].snoopData, ht[line].snoopPoison);
  elsif FixTimeoutPoisonsOwner & exists s: Socket do OwnerSnooped(line, s) endexists then
    WriteMemory(line, 0, true);
    if dir[line].present & dir[line].owned then
      for s: Socket do
        dir[line].vector[s] := false;
      endfor;
      dir[line].owned := false;
    endif;
  endif;

  -- error completion, unless the grant has gone
  if ht[line].phase = PhaseSnoop | !FixQuietAfterGrant then
    switch t.kind
    case TxRdShared, TxRdOwn, TxUpgrade:
      SendCtl(ErrRsp, h, t.source, line, false);
    case TxConsultShared, TxConsultOwn:
      localWait[line] := false;
    endswitch;
  endif;
  Finish(line);
end;

-- something for the requester's line is on its way
function InFlight(s: Socket; line: Line): boolean;
begin
  if ctl[s].count > 0 then
    return true;
  endif;
  for m: MsgType do
    if net[line][s][m].valid then
      return true;
    endif;
  endfor;
  return false;
end;

-- The link fails once in traffic and loses the chosen message, or none when
-- it is not on that message's route, and the instances at its ends go viral.
ruleset line: Line; remote: Socket; mtype: MsgType; lose: boolean; homeEnd: boolean;
        remoteEnd: boolean do
  rule "link fails"
    FailOn & !failed & !draining & IsRemote(remote, line)
    & (lose -> net[line][remote][mtype].valid) & (!lose -> mtype = RdShared)
  ==>
  begin
    failed := true;
    if lose then
      undefine net[line][remote][mtype];
      net[line][remote][mtype].valid := false;
    endif;
    if homeEnd then
      GoViral(HomeOf(line));
    endif;
    if remoteEnd then
      GoViral(remote);
    endif;
  end;
end;

-- a snoop, answer, grant or ack of the home entry is still on its way
function EntryInFlight(line: Line): boolean;
var r: Socket;
begin
  if ht[line].phase = PhaseAck then
    r := ht[line].queue[0].source;
    return net[line][r][DataS].valid | net[line][r][DataM].valid
           | net[line][r][CompUpgrade].valid | net[line][r][PushData].valid
           | net[line][r][CompAck].valid | net[line][r][PushAck].valid;
  endif;
  for s: Socket do
    if ht[line].pending[s]
       & (net[line][s][SnpShared].valid | net[line][s][SnpInv].valid
          | rt[s][line].snoop != SnoopNone
          | net[line][s][SnpRsp].valid | net[line][s][SnpRspData].valid) then
      return true;
    endif;
  endfor;
  return false;
end;

-- After the failure a waiting home entry may time out. A requester's entry times out only when nothing for
-- it is on its way, because its request would otherwise meet the socket's
-- next one in the network.
ruleset line: Line do
  rule "home entry times out"
    failed & ht[line].count > 0
    & (ht[line].phase = PhaseAck | (ht[line].phase = PhaseSnoop & !PendingEmpty(line)))
    & (LateMessages | !EntryInFlight(line))
  ==>
  begin
    HomeTimeout(line);
  end;
end;

ruleset s: Socket; line: Line do
  rule "requester entry times out"
    failed & IsRemote(s, line) & rt[s][line].kind != RtNone & !InFlight(s, line)
  ==>
  begin
    viral[s] := true;
    EndWithError(s, line);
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
      rt[s][line].snoopOld := false;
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
    ht[line].victimOwner := false;
    undefine dir[line];
    dir[line].present := false;
    undefine push[line];
    push[line].armed := false;
    memory[line] := 0;
    memoryPoison[line] := false;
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
    viral[s] := false;
  endfor;
  pool.grantDue := 0;
  pool.pushBusy := false;
  pool.evictBusy := false;
  draining := false;
  failed := false;
  afterBudget := AfterFailure;
end;
end;

-- properties

function Holds(s: Socket; line: Line): boolean;
begin
  return cache[s][line].state != CacheI | (IsRemote(s, line) & rt[s][line].pushValid);
end;

invariant "one writer or many readers"
  failed | forall line: Line do
    forall s: Socket do
      (cache[s][line].state = CacheM | cache[s][line].state = CacheE)
      -> forall o: Socket do o = s | !Holds(o, line) endforall
         & !(IsRemote(s, line) & rt[s][line].pushValid)
    endforall
  endforall;

invariant "every copy holds the last written value or is poisoned"
  forall line: Line do
    forall s: Socket do
      (cache[s][line].state != CacheI
       -> cache[s][line].poison | cache[s][line].data = lastWrite[line])
      & (IsRemote(s, line) & rt[s][line].pushValid -> rt[s][line].pushData = lastWrite[line])
    endforall
  endforall;

invariant "presence vector covers every remote holder"
  failed | forall line: Line do
    forall s: Socket do
      (IsRemote(s, line) & Holds(s, line))
      -> ((dir[line].present & dir[line].vector[s])
          | (ht[line].count > 0 & ht[line].queue[0].kind = TxBackInv & ht[line].pending[s]))
    endforall
  endforall;

invariant "a remote writer is the recorded owner"
  failed | forall line: Line do
    forall s: Socket do
      (IsRemote(s, line) & cache[s][line].state = CacheM)
      -> ((dir[line].present & dir[line].owned & dir[line].vector[s])
          | (ht[line].count > 0 & ht[line].queue[0].kind = TxBackInv & ht[line].pending[s]))
    endforall
  endforall;

-- The recorded owner still has the newest data, or will be found to have
-- lost it: it holds the line, its RT still has the entry that will bring it,
-- the data is on its way to it, or it is viral.
function OwnerHasData(line: Line): boolean;
begin
  for s: Socket do
    if RemoteOwner(line) & dir[line].vector[s] then
      return cache[s][line].state = CacheM | rt[s][line].kind != RtNone
             | net[line][s][DataM].valid | viral[s];
    endif;
  endfor;
  return false;
end;

-- memory may be behind a dirty copy, data on its way, an owner snoop still
-- to be answered, or a recorded owner
function DirtyElsewhere(line: Line): boolean;
begin
  if OwnerHasData(line) | ht[line].hasData then
    return true;
  endif;
  if ht[line].count > 0 then
    if exists s: Socket do OwnerSnooped(line, s) endexists then
      return true;
    endif;
  endif;
  for i: QueueIndex do
    if i < ht[line].count then
      if ht[line].queue[i].kind = TxWriteBack then
        return true;
      endif;
    endif;
  endfor;
  for s: Socket do
    if cache[s][line].state = CacheM | rt[s][line].kind = RtWriteBack
       | net[line][s][WriteBack].valid | net[line][s][SnpRspData].valid then
      return true;
    endif;
  endfor;
  return false;
end;

invariant "memory holds the last written value or is poisoned"
  forall line: Line do
    DirtyElsewhere(line) | memoryPoison[line] | memory[line] = lastWrite[line]
  endforall;

function Quiet(): boolean;
begin
  if pool.grantDue != 0 then
    return false;
  endif;
  for s: Socket do
    if ctl[s].count != 0 then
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
-- After the failure the sockets only start their last few requests, so the
-- same holds without draining.
rule "start draining"
  !draining & !failed
==>
begin
  draining := true;
end;

rule "drained"
  (draining | failed) & Quiet()
==>
begin
  draining := true;
end;
