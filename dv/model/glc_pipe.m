-- Home tracker allocation and directory pipeline, cycle by cycle

const
  NumSets: 2;
  NumBanks: 2;
  LinesPerSet: 2;
  NumLines: 4;
  QueueMax: 3;
  Requests: 4;

  -- Off is the contract. On samples the lock in D2 and holds a new
  -- transaction in allocation while its line is the victim in D2 or D3.
  VictimGuard: false;

type
  SetIndex: 0..NumSets-1;
  BankIndex: 0..NumBanks-1;
  LineIndex: 0..NumLines-1;
  Tag: 0..LinesPerSet-1;
  Count: 0..3;
  Budget: 0..Requests;

  OpKind: enum { OpLookup, OpUpdate };

  -- one way per set, so every miss in a used set needs a victim
  Way: record
    valid: boolean;
    tag: Tag;
    count: Count;
    holders: boolean;
  end;

  Op: record
    valid: boolean;
    kind: OpKind;
    line: LineIndex;
    holders: boolean;
    data: Way;
    lock: boolean;
    wait: boolean;
    victimValid: boolean;
    victim: LineIndex;
  end;

  HeadKind: enum { HeadNone, HeadRequest, HeadBackInv };
  HeadPhase: enum { PhaseIssue, PhasePipe, PhaseBusy, PhaseUpdate };

  LineState: record
    head: HeadKind;
    phase: HeadPhase;
    holders: boolean;
    updated: boolean;
    queued: 0..QueueMax;
  end;

  Arrival: record
    valid: boolean;
    line: LineIndex;
    holders: boolean;
  end;

var
  bank: array [SetIndex] of Way;
  reference: array [SetIndex] of Way;
  d1: Op;
  d2: Op;
  d3: Op;
  lines: array [LineIndex] of LineState;
  alloc: Arrival;
  arrivedThisCycle: boolean;
  budget: Budget;

function SetOf(line: LineIndex): SetIndex;
begin
  return line / LinesPerSet;
end;

function TagOf(line: LineIndex): Tag;
begin
  return line % LinesPerSet;
end;

function BankOf(set: SetIndex): BankIndex;
begin
  return set % NumBanks;
end;

function LineOf(set: SetIndex; tag: Tag): LineIndex;
begin
  return set * LinesPerSet + tag;
end;

function Active(line: LineIndex): boolean;
begin
  return lines[line].head != HeadNone;
end;

function SameWay(a: Way; b: Way): boolean;
begin
  if a.valid != b.valid then
    return false;
  endif;
  return !a.valid | (a.tag = b.tag & a.count = b.count & a.holders = b.holders);
end;

-- same-set and bank stalls at issue
function IssueStall(line: LineIndex): boolean;
var set: SetIndex;
begin
  set := SetOf(line);
  if d1.valid & SetOf(d1.line) = set then return true; endif;
  if d2.valid & SetOf(d2.line) = set then return true; endif;
  if d3.valid & SetOf(d3.line) = set then return true; endif;
  if d2.valid & BankOf(SetOf(d2.line)) = BankOf(set) then return true; endif;
  return false;
end;

function WantsIssue(line: LineIndex): boolean;
begin
  return lines[line].head = HeadRequest
         & (lines[line].phase = PhaseIssue | lines[line].phase = PhaseUpdate);
end;

-- D2 decision on the set read in D1, checked against the reference set
procedure Decide(var op: Op);
var set: SetIndex;
var ref: Way;
var hit: boolean;
begin
  set := SetOf(op.line);
  ref := reference[set];
  assert SameWay(op.data, ref) "lookup read a set before an earlier write to it landed";

  op.wait := false;
  op.victimValid := false;
  hit := op.data.valid & op.data.tag = TagOf(op.line);
  if hit then
    op.data.count := (op.data.count + 1) % 4;
    if op.kind = OpLookup then
      op.data.holders := op.holders;
    endif;
  elsif op.kind = OpUpdate then
    -- update on a miss changes nothing
  elsif op.data.valid
        & (op.lock | (VictimGuard & Active(LineOf(set, op.data.tag)))) then
    op.wait := true;
  else
    if op.data.valid & op.data.holders then
      op.victimValid := true;
      op.victim := LineOf(set, op.data.tag);
      assert !Active(op.victim) "victim line has an active home tracker entry";
    endif;
    op.data.valid := true;
    op.data.tag := TagOf(op.line);
    op.data.count := 1;
    op.data.holders := op.holders;
  endif;
  if !op.wait then
    reference[set] := op.data;
  endif;
end;

procedure StartHead(line: LineIndex; kind: HeadKind; holders: boolean);
begin
  assert lines[line].head = HeadNone "two transactions hold one line";
  lines[line].head := kind;
  if kind = HeadRequest then
    lines[line].phase := PhaseIssue;
    lines[line].holders := holders;
    lines[line].updated := false;
  else
    lines[line].phase := PhaseBusy;
    undefine lines[line].holders;
    undefine lines[line].updated;
  endif;
end;

-- clock edge. pick is the head that the tracker offers for issue, NumLines for none.
ruleset pick: 0..NumLines do
  rule "clock"
    pick = NumLines
    | (WantsIssue(pick) & !IssueStall(pick))
  ==>
  var next1: Op;
  var next2: Op;
  var next3: Op;
  var done: Op;
  var allocated: Arrival;
  begin
    -- single-port bank
    if d1.valid & d3.valid then
      assert BankOf(SetOf(d1.line)) != BankOf(SetOf(d3.line))
        "bank read and write in one cycle";
    endif;

    -- D3 write and response
    done := d3;
    if done.valid & !done.wait then
      bank[SetOf(done.line)] := done.data;
    endif;

    -- D2 decision
    next3 := d2;
    if next3.valid then
      Decide(next3);
    endif;

    -- D1 read and lock mask
    next2 := d1;
    if next2.valid then
      next2.data := bank[SetOf(next2.line)];
      next2.lock := false;
      if bank[SetOf(next2.line)].valid then
        next2.lock := Active(LineOf(SetOf(next2.line), bank[SetOf(next2.line)].tag));
      endif;
    endif;

    -- D0 issue
    undefine next1;
    next1.valid := false;
    if pick != NumLines then
      next1.valid := true;
      next1.line := pick;
      if lines[pick].phase = PhaseIssue then
        next1.kind := OpLookup;
        next1.holders := lines[pick].holders;
      else
        next1.kind := OpUpdate;
        next1.holders := false;
      endif;
      lines[pick].phase := PhasePipe;
    endif;

    -- allocation stage line match, against the entries before this edge
    allocated := alloc;

    -- response to the tracker
    if done.valid then
      if done.wait then
        if done.kind = OpLookup then
          lines[done.line].phase := PhaseIssue;
        else
          lines[done.line].phase := PhaseUpdate;
        endif;
      else
        lines[done.line].phase := PhaseBusy;
        if done.kind = OpUpdate then
          lines[done.line].updated := true;
        endif;
      endif;
    endif;

    if allocated.valid & VictimGuard then
      if (next3.valid & next3.victimValid & next3.victim = allocated.line)
         | (done.valid & done.victimValid & done.victim = allocated.line) then
        allocated.valid := false;
      endif;
    endif;

    if allocated.valid then
      if Active(allocated.line) then
        assert lines[allocated.line].queued < QueueMax "line queue overflow";
        lines[allocated.line].queued := lines[allocated.line].queued + 1;
      else
        StartHead(allocated.line, HeadRequest, allocated.holders);
      endif;
    endif;

    if done.valid & done.victimValid then
      StartHead(done.victim, HeadBackInv, false);
    endif;

    if allocated.valid | !alloc.valid then
      undefine alloc;
      alloc.valid := false;
    endif;
    arrivedThisCycle := false;

    undefine d1;
    undefine d2;
    undefine d3;
    d1 := next1;
    if !next1.valid then undefine d1; d1.valid := false; endif;
    d2 := next2;
    if !next2.valid then undefine d2; d2.valid := false; endif;
    d3 := next3;
    if !next3.valid then undefine d3; d3.valid := false; endif;
  end;
end;

-- a new transaction for the allocation stage
ruleset line: LineIndex; holders: boolean do
  rule "arrival"
    budget > 0 & !arrivedThisCycle & !alloc.valid
  ==>
  begin
    budget := budget - 1;
    arrivedThisCycle := true;
    alloc.valid := true;
    alloc.line := line;
    alloc.holders := holders;
  end;
end;

-- the head's messages finish and the next queued transaction takes the line
ruleset line: LineIndex do
  rule "head finishes"
    lines[line].head != HeadNone & lines[line].phase = PhaseBusy
  ==>
  begin
    if lines[line].queued > 0 then
      lines[line].queued := lines[line].queued - 1;
      lines[line].head := HeadRequest;
      lines[line].phase := PhaseIssue;
      lines[line].holders := true;
      lines[line].updated := false;
    else
      lines[line].head := HeadNone;
      undefine lines[line].phase;
      undefine lines[line].holders;
      undefine lines[line].updated;
    endif;
  end;

  rule "head asks for an update"
    lines[line].head = HeadRequest & lines[line].phase = PhaseBusy
    & !lines[line].updated
  ==>
  begin
    lines[line].phase := PhaseUpdate;
  end;
end;

startstate
begin
  for set: SetIndex do
    undefine bank[set];
    bank[set].valid := false;
    undefine reference[set];
    reference[set].valid := false;
  endfor;
  undefine d1;
  d1.valid := false;
  undefine d2;
  d2.valid := false;
  undefine d3;
  d3.valid := false;
  for line: LineIndex do
    undefine lines[line];
    lines[line].head := HeadNone;
    lines[line].queued := 0;
  endfor;
  undefine alloc;
  alloc.valid := false;
  arrivedThisCycle := false;
  budget := Requests;
end;

invariant "a queue has a head"
  forall line: LineIndex do
    lines[line].queued > 0 -> lines[line].head != HeadNone
  endforall;

liveness "every transaction completes"
  budget = 0 & !alloc.valid & !d1.valid & !d2.valid & !d3.valid
  & forall line: LineIndex do lines[line].head = HeadNone endforall;
