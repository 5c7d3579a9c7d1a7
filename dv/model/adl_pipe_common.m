-- helpers

procedure clearDrain(var stage : DrainStage);
begin
  undefine stage;
  stage.valid := false;
end;

procedure clearLoad(var stage : LoadStage);
begin
  undefine stage;
  stage.valid := false;
end;

procedure clearSnoop(var stage : SnoopStage);
begin
  undefine stage;
  stage.valid := false;
end;

procedure clearMiss(var miss : Miss);
begin
  undefine miss;
  miss.valid := false;
end;

procedure clearClean(var clean : Clean);
begin
  undefine clean;
  clean.valid := false;
end;

procedure clearLine(var line : LineState);
begin
  undefine line;
  line.state := Invalid;
  line.r := false;
  line.w := false;
end;

procedure freeEntry(var n : Block; e : Entry);
begin
  for o : Entry do
    if n.sb[o].valid & n.sb[o].age > n.sb[e].age then
      n.sb[o].age := n.sb[o].age - 1;
    end;
  end;
  undefine n.sb[e];
  n.sb[e].valid := false;
end;

function entryCount(s : Block) : 0 .. StoreEntries;
var count : 0 .. StoreEntries;
begin
  count := 0;
  for e : Entry do
    if s.sb[e].valid then count := count + 1; end;
  end;
  return count;
end;

function snoopInFlight(s : Block; l : Line) : boolean;
begin
  return (s.s1.valid & s.s1.line = l) | (s.s2.valid & s.s2.line = l)
         | (s.s3.valid & s.s3.line = l);
end;

-- the next value of the line is visible: copies elsewhere and reads of the
-- open transaction are out of date
procedure publish(var n : Block; l : Line);
begin
  n.memory[l] := Stale;
  if n.clean[l].valid then n.clean[l].data := Stale; end;
  if n.read[l] = ReadCurrent then n.read[l] := ReadOverwritten; end;
end;

procedure markRead(var n : Block; l : Line; own : boolean; value : Value);
begin
  if !own then
    assert value = Fresh "transactional load returns an old value";
    if n.read[l] = Unread then n.read[l] := ReadCurrent; end;
  end;
end;

function fillWaiting(s : Block) : boolean;
begin
  return exists l : Line do s.miss[l].valid & s.miss[l].step = MissFilled end;
end;

-- an outermost commit may start: nothing transactional is left in flight
function commitReady(s : Block) : boolean;
begin
  return s.tx = TxActive & s.ctrl = CtrlCommit
         & (forall e : Entry do !(s.sb[e].valid & s.sb[e].tx) end)
         & !(s.c0.valid & s.c0.tx) & !(s.c1.valid & s.c1.tx)
         & (forall l : Line do !(s.miss[l].valid & s.miss[l].txLoad) end);
end;

-- home node: one snoop per line at a time, only to a listed holder, never
-- between a fill and its COMP_ACK
function snoopAllowed(snoopIn : SnoopIn; l : Line) : boolean;
begin
  return snoopIn = SnoopNone
         | (!snoopInFlight(b, l)
            & !(b.miss[l].valid
                & (b.miss[l].step = MissFilled | b.miss[l].step = MissInstalled))
            & ((SharedSnoops & b.listed[l] = ListedOwner)
               | (snoopIn = SnoopInval & b.listed[l] != ListedNone)));
end;

-- stages of the cycle rule

-- fill install: needs both tag copies, so not in a cycle with a snoop lookup
procedure findFill(snoopIn : SnoopIn; var install : boolean; var installLine : Line);
begin
  install := false;
  if snoopIn = SnoopNone then
    for l : Line do
      if b.miss[l].valid & b.miss[l].step = MissFilled then
        install := true;
        installLine := l;
      end;
    end;
  end;
end;

-- S3: SNP_RSP, and the data rows read from where S1 found the line
procedure snoopRespond(var n : Block);
begin
  if b.s3.valid then
    alias s : b.s3; l : b.s3.line do
      if s.data then
        if s.fromEntry then
          assert b.clean[l].valid "snoop data from a freed write-back entry";
          assert b.clean[l].data = Fresh "snoop data from the write-back entry is old";
        else
          assert snoopDataCurrent(s) "snoop data from the line is old or speculative";
        end;
        n.memory[l] := Fresh;
      else
        assert b.memory[l] = Fresh "snoop answered without data while L2 is old";
      end;
      if s.final = Shared then
        n.listed[l] := ListedSharer;
      else
        n.listed[l] := ListedNone;
      end;
    end;
  end;
end;

-- S2: the registered outcome changes the line at the end of the cycle
procedure snoopUpdate(var n : Block);
begin
  n.s3 := b.s2;
  if b.s2.valid then
    alias s : b.s2; l : b.s2.line do
      if s.data & !s.fromEntry then
        readSnoopRows(n, l);
      end;
      if s.final = Invalid then
        clearLine(n.lines[l]);
      elsif b.lines[l].state != Invalid then
        n.lines[l].state := Shared;
      end;
    end;
  end;
end;

-- S1 outcome from the compare and the matches of the cycle; R and W come back
-- as the snoop saw them
procedure snoopLookup(var n : Block; state : Mesi; var r : boolean; var w : boolean;
                      dirty : boolean);
begin
  alias s : b.s1; next : n.s2 do
    -- from the first commit cycle the sets are seen as clear
    if b.tx != TxActive then
      if (b.tx = TxCommit1 | b.tx = TxCommit2) & w then
        n.sawCommitted := true;
      end;
      r := false;
      w := false;
    end;
    next.valid := true;
    next.line := s.line;
    next.op := s.op;
    next.early := b.tx = TxActive;
    next.fromEntry := false;
    next.conflict := w | (r & s.op = SnpInval);
    if w then
      next.final := Invalid;
      next.data := false;
      n.sawSpeculative := true;
    elsif state = Invalid then
      next.final := Invalid;
      next.data := b.clean[s.line].valid;
      next.fromEntry := b.clean[s.line].valid;
    else
      next.data := dirty;
      if s.op = SnpShared & !next.conflict then
        next.final := Shared;
      else
        next.final := Invalid;
      end;
    end;
  end;
end;

-- S0: the arriving snoop reads tag copy 1
procedure snoopArrive(var n : Block; snoopIn : SnoopIn; snoopLine : Line);
begin
  clearSnoop(n.s1);
  if snoopIn != SnoopNone then
    n.s1.valid := true;
    n.s1.line := snoopLine;
    if snoopIn = SnoopShared then
      n.s1.op := SnpShared;
    else
      n.s1.op := SnpInval;
    end;
  end;
end;

-- D1 of a line that is not held in E or M: wait for a fill or miss
procedure drainMiss(var n : Block; e : Entry);
begin
  alias l : b.sb[e].line do
    if b.miss[l].valid
       & (b.miss[l].step = MissFilled | b.miss[l].step = MissInstalled) then
      n.sb[e].bound := false;
    else
      if !b.miss[l].valid then
        n.miss[l].valid := true;
        n.miss[l].op := RdUnique;
        n.miss[l].txLoad := false;
        n.miss[l].step := MissSent;
      end;
      n.sb[e].waitMiss := true;
      n.sb[e].bound := true;
    end;
  end;
end;

-- D0: tag copy 1 goes to the snoop lookup and the fill first
procedure drainAdvance(var n : Block; snoopIn : SnoopIn; install : boolean; room : boolean);
begin
  clearDrain(n.d1);
  clearDrain(n.d0);
  if b.d0.valid then
    if snoopIn = SnoopNone & !install & room then
      n.d1 := b.d0;
    else
      n.d0 := b.d0;
    end;
  end;
end;

-- C1 miss: join the MSHR of the line or take one
procedure loadMiss(var n : Block);
begin
  alias l : b.c1.line do
    if n.miss[l].valid then
      if b.c1.tx then
        n.miss[l].txLoad := true;
      end;
    else
      n.miss[l].valid := true;
      n.miss[l].op := RdShared;
      n.miss[l].txLoad := b.c1.tx;
      -- an entry taken by D1 in this cycle holds the read too
      if n.clean[l].valid then
        n.miss[l].step := MissHeld;
      else
        n.miss[l].step := MissSent;
      end;
    end;
  end;
end;

-- C0: tag copy 0 goes to the fill tag write first
procedure loadAdvance(var n : Block; install : boolean);
begin
  clearLoad(n.c0);
  if b.c0.valid then
    if install | n.c1.valid then
      n.c0 := b.c0;
    else
      n.c1 := b.c0;
      startSearch(n.c1);
    end;
  end;
end;

-- fill install at the end of the cycle
procedure installFill(var n : Block; l : Line; abortNow : boolean);
begin
  if b.miss[l].grant = GrantExclusive then
    n.lines[l].state := Exclusive;
  else
    n.lines[l].state := Shared;
  end;
  setLine(n, l, Fresh);
  if n.miss[l].txLoad & !abortNow then
    n.lines[l].r := true;
    markRead(n, l, false, Fresh);
  end;
  for e : Entry do
    if n.sb[e].valid & n.sb[e].line = l then
      n.sb[e].waitMiss := false;
    end;
  end;
  n.miss[l].step := MissInstalled;
  n.miss[l].txLoad := false;
end;

-- COMP_ACK of an E grant waits for the stores bound to it
procedure ackFills(var n : Block);
begin
  for l : Line do
    if n.miss[l].valid & n.miss[l].step = MissInstalled
       & (n.miss[l].grant != GrantExclusive
          | !exists e : Entry do n.sb[e].valid & n.sb[e].line = l & n.sb[e].bound end) then
      clearMiss(n.miss[l]);
    end;
  end;
end;

-- second commit cycle: the written lines become the committed value
procedure commitWrites(var n : Block);
begin
  for l : Line do
    if b.read[l] = ReadOverwritten | n.read[l] = ReadOverwritten then
      error "committed transaction read a value overwritten before its commit";
    end;
  end;
  assert !b.sawSpeculative "a snoop saw part of the commit as not yet written";
  for l : Line do
    if n.lines[l].w then
      publish(n, l);
      setLine(n, l, Fresh);
    end;
    n.lines[l].r := false;
    n.lines[l].w := false;
    n.read[l] := Unread;
  end;
  if n.s3.valid & n.s3.data & !n.s3.fromEntry then
    commitSnoopData(n.s3);
  end;
  n.tx := TxIdle;
  n.ctrl := CtrlNone;
  n.sawCommitted := false;
end;

-- ghost: a peer may write once an early SNP_INVAL has taken the line
procedure earlyInvalidate(var n : Block);
begin
  if b.s2.valid & b.s2.op = SnpInval & b.s2.early & !b.s2.conflict then
    if n.read[b.s2.line] = ReadCurrent then
      n.read[b.s2.line] := ReadOverwritten;
    end;
  end;
end;

-- abort edge after the lines: drop the stores and every drain and tx flag in flight
procedure abortStores(var n : Block);
begin
  for e : Entry do
    if n.sb[e].valid then
      assert n.sb[e].tx "plain store in the store buffer at an abort";
      undefine n.sb[e];
      n.sb[e].valid := false;
    end;
  end;
  clearDrain(n.d0);
  clearDrain(n.d1);
  if n.c0.valid then n.c0.tx := false; end;
  if n.c1.valid then n.c1.tx := false; end;
  -- a stale COMP_ACK hold goes with the dropped stores
  for l : Line do
    if n.miss[l].valid & n.miss[l].step = MissInstalled then
      clearMiss(n.miss[l]);
    end;
  end;
  n.ctrl := CtrlNone;
  n.sawSpeculative := false;
  n.tx := TxIdle;
end;

startstate "reset"
begin
  undefine b;
  for l : Line do
    clearLine(b.lines[l]);
    clearMiss(b.miss[l]);
    clearClean(b.clean[l]);
    b.listed[l] := ListedNone;
    b.memory[l] := Fresh;
    b.read[l] := Unread;
  end;
  for e : Entry do
    b.sb[e].valid := false;
  end;
  clearDrain(b.d0);
  clearDrain(b.d1);
  resetStages();
  clearLoad(b.c0);
  clearLoad(b.c1);
  clearSnoop(b.s1);
  clearSnoop(b.s2);
  clearSnoop(b.s3);
  b.tx := TxIdle;
  b.ctrl := CtrlNone;
  b.sawSpeculative := false;
  b.sawCommitted := false;
end;
