-- Home tracker allocation and directory pipeline, cycle by cycle

const
  -- Full size, which does not finish within the time limit. Each make run
  -- checks a copy with three requests or with one set.
  NumSets: 2;
  NumBanks: 2;
  LinesPerSet: 2;
  NumLines: NumSets * LinesPerSet;
  QueueMax: 3;
  Requests: 4;
  VictimDepth: 4;

  -- All on as built, and each must fail when switched off. DropDemotedIssue
  -- drops the operation of a demoted head from the issue register in the
  -- cycle after the demotion, without issuing it. HoldLookupIssue keeps every
  -- lookup in the issue register while a victim waits or is being placed.
  -- LockAtIssue takes the lock in the cycle in which the operation moves to
  -- D1; off, it is taken when the operation is loaded into the issue register.
  DropDemotedIssue: true;
  HoldLookupIssue: true;
  LockAtIssue: true;

type
  SetIndex: 0..NumSets-1;
  BankIndex: 0..NumBanks-1;
  LineIndex: 0..NumLines-1;
  Tag: 0..LinesPerSet-1;
  Count: 0..1;
  Budget: 0..Requests;
  VictimSlot: 0..VictimDepth-1;
  VictimCount: 0..VictimDepth;
  -- a picker's choice among the heads of its bank
  FillChoice: 0..NumLines/NumBanks-1;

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
    demoted: boolean;
  end;

  -- demoted marks an operation whose head was demoted at the last edge, in
  -- place of the tracker's register of the demoted entry
  Issue: record
    valid: boolean;
    kind: OpKind;
    line: LineIndex;
    demoted: boolean;
    lock: boolean;
  end;

  -- a picker's registered winner, one per bank
  Group: record
    valid: boolean;
    line: LineIndex;
  end;

  HeadKind: enum { HeadNone, HeadRequest, HeadBackInv };
  HeadPhase: enum { PhaseIssue, PhasePipe, PhaseBusy, PhaseUpdate };

  -- wayKnown is the head's way_valid, which the lock mask is built from
  LineState: record
    head: HeadKind;
    phase: HeadPhase;
    holders: boolean;
    updated: boolean;
    wayKnown: boolean;
    queued: 0..QueueMax;
  end;

  Arrival: record
    valid: boolean;
    line: LineIndex;
    holders: boolean;
  end;

  -- allocation decided in one cycle and written to the entries in the next
  Apply: record
    valid: boolean;
    line: LineIndex;
    backInv: boolean;
    behind: boolean;
    holders: boolean;
  end;

var
  bank: array [SetIndex] of Way;
  reference: array [SetIndex] of Way;
  issue: Issue;
  groups: array [BankIndex] of Group;
  d1: Op;
  d2: Op;
  d3: Op;
  lines: array [LineIndex] of LineState;
  victims: array [VictimSlot] of LineIndex;
  victimCount: VictimCount;
  alloc: Arrival;
  apply: Apply;
  arrivedThisCycle: boolean;
  budget: Budget;
  -- from the victim choice until its back-invalidation ends
  uninvalidated: array [LineIndex] of boolean;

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

-- lock mask of the single way: a line head of the set that knows its way
function Locked(set: SetIndex): boolean;
begin
  for tag: Tag do
    if lines[LineOf(set, tag)].head != HeadNone
       & lines[LineOf(set, tag)].wayKnown then
      return true;
    endif;
  endfor;
  return false;
end;

function VictimComing(): boolean;
begin
  return victimCount > 0 | (apply.valid & apply.backInv);
end;

function Demoting(line: LineIndex): boolean;
begin
  return apply.valid & apply.backInv & apply.behind & apply.line = line;
end;

function Dropped(): boolean;
begin
  return DropDemotedIssue & issue.valid & issue.demoted;
end;

function Fires(): boolean;
begin
  if !issue.valid then return false; endif;
  if Dropped() then return false; endif;
  if HoldLookupIssue & issue.kind = OpLookup & VictimComing() then
    return false;
  endif;
  return !IssueStall(issue.line);
end;

-- a winner still offered to the issue register. A winner being demoted is
-- still offered in its demotion cycle. The tracker does not check the
-- winner's request again, because a head only stops wanting to issue when its
-- operation is loaded or it is demoted.
function Live(bank: BankIndex): boolean;
begin
  return groups[bank].valid;
end;

-- a winner that the issue register may take: the register is empty, fires or
-- is dropped, and the winner's bank is not the bank of the operation in D1
function Eligible(bank: BankIndex): boolean;
begin
  if issue.valid & !Fires() & !Dropped() then return false; endif;
  if d1.valid & BankOf(SetOf(d1.line)) = bank then return false; endif;
  return Live(bank);
end;

-- the issue register takes one eligible winner whenever there is one
function CanTake(take: 0..NumBanks): boolean;
begin
  if take != NumBanks then return Eligible(take); endif;
  for b: BankIndex do
    if Eligible(b) then return false; endif;
  endfor;
  return true;
end;

-- a head that the bank may pick: it wants to issue, it is not being demoted,
-- and it is not the operation in the issue register or the winner the bank
-- held
function Candidate(bank: BankIndex; line: LineIndex): boolean;
begin
  if BankOf(SetOf(line)) != bank then return false; endif;
  if !WantsIssue(line) then return false; endif;
  if Demoting(line) then return false; endif;
  if issue.valid & issue.line = line then return false; endif;
  if groups[bank].valid & groups[bank].line = line then return false; endif;
  return true;
end;

-- the line that a bank whose winner is gone or taken picks: its choice-th
-- candidate, NumLines for none
function FillLine(bank: BankIndex; choice: FillChoice; take: 0..NumBanks): 0..NumLines;
var seen: 0..NumLines;
begin
  if Live(bank) & take != bank then return NumLines; endif;
  seen := 0;
  for line: LineIndex do
    if Candidate(bank, line) then
      if seen = choice then return line; endif;
      seen := seen + 1;
    endif;
  endfor;
  return NumLines;
end;

-- a bank picks one whenever it has a candidate, so choice 0 stands for no
-- pick only when there is none
function CanFill(bank: BankIndex; choice: FillChoice; take: 0..NumBanks): boolean;
begin
  return choice = 0 | FillLine(bank, choice, take) != NumLines;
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
    op.data.count := (op.data.count + 1) % 2;
    if op.kind = OpLookup then
      op.data.holders := op.holders;
    endif;
  elsif op.kind = OpUpdate then
    -- update on a miss changes nothing
  elsif op.data.valid & op.lock then
    op.wait := true;
  else
    if op.data.valid & op.data.holders then
      op.victimValid := true;
      op.victim := LineOf(set, op.data.tag);
      assert !uninvalidated[op.victim] "one line chosen as a victim twice";
      assert lines[op.victim].head = HeadNone
             | (lines[op.victim].head = HeadRequest
                & lines[op.victim].phase = PhaseIssue)
        "victim line has a head that has looked up";
      uninvalidated[op.victim] := true;
    endif;
    op.data.valid := true;
    op.data.tag := TagOf(op.line);
    op.data.count := 1;
    op.data.holders := op.holders;
  endif;
  if op.kind = OpLookup & !op.wait then
    assert !uninvalidated[op.line]
      "lookup decides while the line's old holders are not invalidated";
  endif;
  if !op.wait then
    reference[set] := op.data;
  endif;
end;

procedure StartRequest(line: LineIndex; holders: boolean);
begin
  assert lines[line].head = HeadNone "two transactions hold one line";
  lines[line].head := HeadRequest;
  lines[line].phase := PhaseIssue;
  lines[line].holders := holders;
  lines[line].updated := false;
  lines[line].wayKnown := false;
end;

-- clock edge. take is the bank whose winner enters the issue register,
-- NumBanks for none. chooseLow and chooseHigh name the candidates that banks 0
-- and 1 pick as their new winners. room says whether the eviction reserve has
-- an entry this cycle.
ruleset take: 0..NumBanks; chooseLow: FillChoice; chooseHigh: FillChoice; room: boolean do
  rule "clock"
    (room -> victimCount > 0) & CanTake(take) & CanFill(0, chooseLow, take)
    & (NumBanks = 1 ? chooseHigh = 0 : CanFill(NumBanks - 1, chooseHigh, take))
  ==>
  var next1: Op;
  var next2: Op;
  var next3: Op;
  var done: Op;
  var nextIssue: Issue;
  var fire: boolean;
  var next: Apply;
  var load: 0..NumLines;
  var nextGroups: array [BankIndex] of Group;
  var fillLow: 0..NumLines;
  var fillHigh: 0..NumLines;
  begin
    -- new winners, from the heads before this edge
    fillLow := FillLine(0, chooseLow, take);
    fillHigh := NumLines;
    if NumBanks > 1 then
      fillHigh := FillLine(NumBanks - 1, chooseHigh, take);
    endif;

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

    -- D1 read, the lock mask registered at issue
    next2 := d1;
    if next2.valid then
      next2.data := bank[SetOf(next2.line)];
    endif;

    -- D0 issue from the issue register
    fire := Fires();
    undefine next1;
    next1.valid := false;
    if fire then
      next1.valid := true;
      next1.line := issue.line;
      next1.kind := issue.kind;
      next1.demoted := issue.demoted;
      if LockAtIssue then
        next1.lock := Locked(SetOf(issue.line));
      else
        next1.lock := issue.lock;
      endif;
      if issue.demoted then
        next1.holders := true;
      elsif issue.kind = OpLookup then
        next1.holders := lines[issue.line].holders;
      else
        next1.holders := false;
      endif;
    endif;

    for b: BankIndex do
      if Live(b) then
        assert WantsIssue(groups[b].line)
               & !(issue.valid & issue.line = groups[b].line)
          "a picker's winner no longer wants to issue";
      endif;
    endfor;

    -- issue register load from a bank's winner, and the banks' new winners,
    -- from the heads before this edge
    if take = NumBanks then
      load := NumLines;
    else
      load := groups[take].line;
    endif;
    -- A kept winner that is being demoted is let go at this edge without a
    -- new pick, so its bank offers nothing in the next cycle and picks then.
    -- The tracker keeps a dropped flag instead, to the same effect.
    for b: BankIndex do
      nextGroups[b] := groups[b];
      if Live(b) & take != b & Demoting(groups[b].line) then
        undefine nextGroups[b];
        nextGroups[b].valid := false;
      elsif !Live(b) | take = b then
        undefine nextGroups[b];
        nextGroups[b].valid := false;
        if b = 0 & fillLow != NumLines then
          nextGroups[b].valid := true;
          nextGroups[b].line := fillLow;
        elsif b = NumBanks - 1 & b != 0 & fillHigh != NumLines then
          nextGroups[b].valid := true;
          nextGroups[b].line := fillHigh;
        endif;
      endif;
    endfor;
    nextIssue := issue;
    if fire | Dropped() then
      undefine nextIssue;
      nextIssue.valid := false;
    endif;
    if load != NumLines then
      nextIssue.valid := true;
      nextIssue.line := load;
      nextIssue.demoted := false;
      -- only the switched-off lock rule reads this copy
      nextIssue.lock := !LockAtIssue & Locked(SetOf(load));
      if lines[load].phase = PhaseIssue then
        nextIssue.kind := OpLookup;
      else
        nextIssue.kind := OpUpdate;
      endif;
    endif;
    if fire & !issue.demoted then
      lines[issue.line].phase := PhasePipe;
    endif;

    -- allocation decision, matched against the entries and the decision
    -- still to be written
    undefine next;
    next.valid := false;
    if victimCount > 0 & room then
      next.valid := true;
      next.line := victims[0];
      next.backInv := true;
      for slot: VictimSlot do
        if slot + 1 < victimCount then
          victims[slot] := victims[slot + 1];
        else
          undefine victims[slot];
        endif;
      endfor;
      victimCount := victimCount - 1;
    elsif alloc.valid then
      next.valid := true;
      next.line := alloc.line;
      next.backInv := false;
      next.holders := alloc.holders;
      undefine alloc;
      alloc.valid := false;
    endif;
    if next.valid then
      next.behind := Active(next.line) | (apply.valid & apply.line = next.line);
    endif;

    -- the decision of the last cycle reaches the entries
    if apply.valid & apply.backInv & apply.behind then
      -- the back-invalidation goes in front of a head that has not looked up
      assert lines[apply.line].head = HeadRequest
             & lines[apply.line].phase = PhaseIssue
             & !lines[apply.line].wayKnown
        "victim line has a head that has looked up";
      assert lines[apply.line].queued < QueueMax "line queue overflow";
      lines[apply.line].queued := lines[apply.line].queued + 1;
      -- the head may have been in the issue register already or loaded in
      -- this cycle
      if nextIssue.valid & nextIssue.line = apply.line then
        nextIssue.demoted := true;
      endif;
    elsif apply.valid & apply.behind then
      assert Active(apply.line) "entry linked behind a line with no head";
      assert lines[apply.line].queued < QueueMax "line queue overflow";
      lines[apply.line].queued := lines[apply.line].queued + 1;
    elsif apply.valid & !apply.backInv then
      StartRequest(apply.line, apply.holders);
    endif;
    if apply.valid & apply.backInv then
      assert apply.behind | !Active(apply.line) "two transactions hold one line";
      lines[apply.line].head := HeadBackInv;
      lines[apply.line].phase := PhaseBusy;
      lines[apply.line].wayKnown := false;
      undefine lines[apply.line].holders;
      undefine lines[apply.line].updated;
    endif;
    apply := next;
    if !apply.valid then undefine apply; apply.valid := false; endif;
    arrivedThisCycle := false;

    -- response to the tracker
    if done.valid & done.demoted then
      -- a demoted entry's lookup that waited is issued again after promotion
      assert done.wait "a demoted entry's lookup wrote the directory";
    elsif done.valid then
      assert lines[done.line].head = HeadRequest
             & lines[done.line].phase = PhasePipe
        "directory response for a line whose head did not issue it";
      if done.wait then
        if done.kind = OpLookup then
          lines[done.line].phase := PhaseIssue;
        else
          lines[done.line].phase := PhaseUpdate;
        endif;
      else
        lines[done.line].phase := PhaseBusy;
        if done.kind = OpLookup then
          lines[done.line].wayKnown := true;
        else
          lines[done.line].updated := true;
        endif;
      endif;
      if done.victimValid then
        assert victimCount < VictimDepth "victim FIFO overflow";
        victims[victimCount] := done.victim;
        victimCount := victimCount + 1;
      endif;
    endif;

    issue := nextIssue;
    if !issue.valid then undefine issue; issue.valid := false; endif;
    groups := nextGroups;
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
-- with the head's way
ruleset line: LineIndex do
  rule "head finishes"
    lines[line].head != HeadNone & lines[line].phase = PhaseBusy
    & !(apply.valid & apply.line = line)
  ==>
  var known: boolean;
  begin
    known := lines[line].head = HeadRequest & lines[line].wayKnown;
    if lines[line].head = HeadBackInv then
      uninvalidated[line] := false;
    endif;
    if lines[line].queued > 0 then
      lines[line].queued := lines[line].queued - 1;
      lines[line].head := HeadRequest;
      lines[line].phase := PhaseIssue;
      lines[line].holders := true;
      lines[line].updated := false;
      lines[line].wayKnown := known;
    else
      lines[line].head := HeadNone;
      undefine lines[line].phase;
      undefine lines[line].holders;
      undefine lines[line].updated;
      lines[line].wayKnown := false;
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
  undefine issue;
  issue.valid := false;
  for b: BankIndex do
    undefine groups[b];
    groups[b].valid := false;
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
    lines[line].wayKnown := false;
    lines[line].queued := 0;
    uninvalidated[line] := false;
  endfor;
  undefine victims;
  victimCount := 0;
  undefine alloc;
  alloc.valid := false;
  undefine apply;
  apply.valid := false;
  arrivedThisCycle := false;
  budget := Requests;
end;

invariant "a queue has a head"
  forall line: LineIndex do
    lines[line].queued > 0 -> lines[line].head != HeadNone
  endforall;

invariant "a head that knows its way finds its line there"
  forall line: LineIndex do
    (lines[line].head = HeadRequest & lines[line].wayKnown)
    -> (reference[SetOf(line)].valid
        & reference[SetOf(line)].tag = TagOf(line))
  endforall;

liveness "every transaction completes"
  budget = 0 & !alloc.valid & !apply.valid & !issue.valid & victimCount = 0
  & forall b: BankIndex do !groups[b].valid endforall
  & !d1.valid & !d2.valid & !d3.valid
  & forall line: LineIndex do lines[line].head = HeadNone endforall;
