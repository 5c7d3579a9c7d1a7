const
  LineCount : 2;
  StoreEntries : 1;

  -- an abort that drops an unsent clean copy releases the read held behind it
  AbortReleasesHeldRead : true;

  -- reductions for the run of make model
  LoadReplay : true;
  SharedSnoops : true;

type
  Line : scalarset(LineCount);
  Entry : scalarset(StoreEntries);
  Age : 0 .. StoreEntries - 1;

  -- Fresh is the last committed write, Spec a store of the open transaction
  Value : enum { Stale, Fresh, Spec };

  Mesi : enum { Invalid, Shared, Exclusive, Modified };
  SnpOp : enum { SnpShared, SnpInval };
  ReqOp : enum { RdShared, RdUnique };
  Grant : enum { GrantShared, GrantExclusive };
  MissStep : enum { MissHeld, MissSent, MissFilled, MissInstalled };
  CleanStep : enum { CleanRequested, CleanSent };
  TxState : enum { TxIdle, TxActive, TxCommit1, TxCommit2 };
  CtrlWait : enum { CtrlNone, CtrlBegin, CtrlCommit };
  Listing : enum { ListedNone, ListedSharer, ListedOwner };
  CoreOp : enum { CoreNone, CoreLoad, CoreStore, CoreBegin, CoreCommit, CoreAbort };
  SnoopIn : enum { SnoopNone, SnoopShared, SnoopInval };
  -- a data way lost to a client of higher priority
  Refusal : enum { RefuseNone, RefuseLoad, RefuseDrain };

  -- ghost record of what the open transaction read
  ReadMark : enum { Unread, ReadCurrent, ReadOverwritten };

  LineState : record
    state : Mesi;
    r : boolean;
    w : boolean;
    data : Value;
  end;

  StoreEntry : record
    valid : boolean;
    line : Line;
    tx : boolean;
    age : Age;
    waitMiss : boolean;
    bound : boolean;
  end;

  DrainStage : record
    valid : boolean;
    entry : Entry;
  end;

  LoadStage : record
    valid : boolean;
    line : Line;
    tx : boolean;
  end;

  SnoopStage : record
    valid : boolean;
    line : Line;
    op : SnpOp;
    final : Mesi;
    data : boolean;
    fromEntry : boolean;
    value : Value;
    conflict : boolean;
    -- ghost: decided before the commit point
    early : boolean;
  end;

  Miss : record
    valid : boolean;
    step : MissStep;
    op : ReqOp;
    grant : Grant;
    txLoad : boolean;
  end;

  Clean : record
    valid : boolean;
    step : CleanStep;
    data : Value;
  end;

  Block : record
    lines : array [Line] of LineState;
    sb : array [Entry] of StoreEntry;
    d0 : DrainStage;
    d1 : DrainStage;
    d2 : DrainStage;
    c0 : LoadStage;
    c1 : LoadStage;
    s1 : SnoopStage;
    s2 : SnoopStage;
    s3 : SnoopStage;
    miss : array [Line] of Miss;
    clean : array [Line] of Clean;
    tx : TxState;
    ctrl : CtrlWait;
    -- home node and ghost state
    listed : array [Line] of Listing;
    memory : array [Line] of Value;
    read : array [Line] of ReadMark;
    sawSpeculative : boolean;
    sawCommitted : boolean;
  end;

var
  b : Block;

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

function inDrain(s : Block; e : Entry) : boolean;
begin
  return (s.d0.valid & s.d0.entry = e) | (s.d1.valid & s.d1.entry = e)
         | (s.d2.valid & s.d2.entry = e);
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

startstate "reset"
begin
  undefine b;
  for l : Line do
    b.lines[l].state := Invalid;
    b.lines[l].r := false;
    b.lines[l].w := false;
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
  clearDrain(b.d2);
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

-- one clock cycle with the core request and the snoop that arrive in it

ruleset coreOp : CoreOp; coreLine : Line; snoopIn : SnoopIn; snoopLine : Line;
        refuse : Refusal do
  rule "cycle"
    (refuse = RefuseNone
     | (refuse = RefuseLoad & LoadReplay & b.c1.valid & b.lines[b.c1.line].state != Invalid)
     | (refuse = RefuseDrain & b.d2.valid))
    -- a line parameter that is not used takes the value of the other one
    & (coreOp = CoreLoad | coreOp = CoreStore | snoopIn = SnoopNone | coreLine = snoopLine)
    & (snoopIn != SnoopNone | coreLine = snoopLine)
    -- core request
    & (coreOp = CoreNone
     | (coreOp = CoreLoad & b.ctrl = CtrlNone & b.tx = TxActive
        & !(b.c0.valid & ((snoopIn = SnoopNone & fillWaiting(b)) | refuse = RefuseLoad)))
     | (coreOp = CoreStore & b.ctrl = CtrlNone & b.tx != TxCommit1 & b.tx != TxCommit2
        & (entryCount(b) < StoreEntries
           | exists e : Entry do
               b.sb[e].valid & b.sb[e].line = coreLine & !inDrain(b, e)
             end))
     | (coreOp = CoreBegin & b.ctrl = CtrlNone & b.tx = TxIdle)
     | (coreOp = CoreCommit & b.ctrl = CtrlNone & b.tx = TxActive)
     | (coreOp = CoreAbort & b.ctrl = CtrlNone & b.tx = TxActive))
    -- home node: one snoop per line at a time, only to a listed holder, never
    -- between a fill and its COMP_ACK
    & (snoopIn = SnoopNone
       | (!snoopInFlight(b, snoopLine)
          & !(b.miss[snoopLine].valid
              & (b.miss[snoopLine].step = MissFilled | b.miss[snoopLine].step = MissInstalled))
          & ((SharedSnoops & b.listed[snoopLine] = ListedOwner)
             | (snoopIn = SnoopInval & b.listed[snoopLine] != ListedNone))))
  ==>
  var n : Block;
      install : boolean;
      installLine : Line;
      conflictAbort : boolean;
      explicitAbort : boolean;
      abortNow : boolean;
      masked : boolean;
      d2Writes : boolean;
      s1Conflict : boolean;
      hit : boolean;
      state : Mesi;
      r : boolean;
      w : boolean;
      placed : boolean;
      oldest : Age;
  begin
    n := b;
    masked := b.tx = TxCommit1 | b.tx = TxCommit2;

    -- fill install: needs both tag copies, so not in a cycle with a snoop lookup
    install := false;
    if snoopIn = SnoopNone then
      for l : Line do
        if b.miss[l].valid & b.miss[l].step = MissFilled then
          install := true;
          installLine := l;
        end;
      end;
    end;

    -- abort sources, masked from the first commit cycle on
    explicitAbort := coreOp = CoreAbort;
    conflictAbort := b.s2.valid & b.s2.conflict & b.tx = TxActive;
    abortNow := b.tx = TxActive & (explicitAbort | conflictAbort);

    -- D2: the row write, unless the line changed or is changing
    d2Writes := false;
    if b.d2.valid then
      alias entry : b.sb[b.d2.entry]; l : b.sb[b.d2.entry].line do
        d2Writes := !abortNow & refuse != RefuseDrain
          & (b.lines[l].state = Exclusive | b.lines[l].state = Modified)
          & !(b.s2.valid & b.s2.line = l);
        cover b.s1.valid & b.s1.line = l & d2Writes "drain in D2 with a snoop of its line in S1";
        cover b.s2.valid & b.s2.line = l "drain in D2 cancelled by S2";
        if d2Writes then
          if entry.tx then
            assert b.tx = TxActive "transactional drain writes outside its transaction";
          end;
          assert forall o : Entry do
                   !(b.sb[o].valid & b.sb[o].line = l & b.sb[o].age < entry.age)
                 end "stores of one line drain out of order";
          n.lines[l].state := Modified;
          if entry.tx then
            n.lines[l].w := true;
            n.lines[l].data := Spec;
          else
            n.lines[l].data := Fresh;
            publish(n, l);
          end;
          freeEntry(n, b.d2.entry);
        end;
      end;
    end;
    clearDrain(n.d2);
    -- a refused write waits in D2 and checks the line again
    if b.d2.valid & refuse = RefuseDrain & !abortNow
       & (b.lines[b.sb[b.d2.entry].line].state = Exclusive
          | b.lines[b.sb[b.d2.entry].line].state = Modified)
       & !(b.s2.valid & b.s2.line = b.sb[b.d2.entry].line) then
      n.d2 := b.d2;
    end;

    -- S3: SNP_RSP, and the data rows read from where S1 found the line
    if b.s3.valid then
      alias s : b.s3; l : b.s3.line do
        if s.data then
          if s.fromEntry then
            assert b.clean[l].valid "snoop data from a freed write-back entry";
            assert b.clean[l].data = Fresh "snoop data from the write-back entry is old";
          else
            assert s.value = Fresh "snoop data from the line is old or speculative";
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

    -- S2: the registered outcome changes the line at the end of the cycle
    n.s3 := b.s2;
    if b.s2.valid then
      alias s : b.s2; l : b.s2.line do
        if s.data & !s.fromEntry then
          n.s3.value := n.lines[l].data;
        end;
        if s.final = Invalid then
          n.lines[l].state := Invalid;
          n.lines[l].r := false;
          n.lines[l].w := false;
          undefine n.lines[l].data;
        elsif b.lines[l].state != Invalid then
          n.lines[l].state := Shared;
        end;
      end;
    end;

    -- S1: compare with MESI, R and W and match the loads and drains in flight
    s1Conflict := false;
    clearSnoop(n.s2);
    if b.s1.valid then
      alias s : b.s1; l : b.s1.line; next : n.s2 do
        state := b.lines[l].state;
        r := b.lines[l].r | (b.c1.valid & b.c1.tx & b.c1.line = l);
        w := b.lines[l].w;
        if d2Writes & b.sb[b.d2.entry].line = l then
          state := Modified;
          w := w | b.sb[b.d2.entry].tx;
        end;
        -- from the first commit cycle the sets are seen as clear
        if b.tx != TxActive then
          cover masked & w "snoop sees a written line as committed";
          if masked & w then
            n.sawCommitted := true;
          end;
          r := false;
          w := false;
        end;
        next.valid := true;
        next.line := l;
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
          next.data := b.clean[l].valid;
          next.fromEntry := b.clean[l].valid;
        else
          next.data := state = Modified;
          if s.op = SnpShared & !next.conflict then
            next.final := Shared;
          else
            next.final := Invalid;
          end;
        end;
        s1Conflict := next.conflict;
        cover r & !w & s.op = SnpInval & !b.lines[l].r "conflict found by a load match in S1";
        cover w & !b.lines[l].w "conflict found by a drain match in S1";
      end;
    end;

    -- S0: the arriving snoop reads tag copy 1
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

    -- D1: compare, then read the row, ask for a clean copy or miss
    if b.d1.valid then
      alias entry : b.sb[b.d1.entry]; l : b.sb[b.d1.entry].line do
        state := b.lines[l].state;
        if b.clean[l].valid then
          n.sb[b.d1.entry].bound := false;
        elsif entry.tx & state = Modified & !b.lines[l].w then
          n.clean[l].valid := true;
          n.clean[l].step := CleanRequested;
          assert b.lines[l].data = Fresh "clean copy of an old or speculative value";
          n.clean[l].data := b.lines[l].data;
        elsif state = Exclusive | state = Modified then
          n.d2 := b.d1;
        elsif b.miss[l].valid
              & (b.miss[l].step = MissFilled | b.miss[l].step = MissInstalled) then
          n.sb[b.d1.entry].bound := false;
        else
          if !b.miss[l].valid then
            n.miss[l].valid := true;
            n.miss[l].op := RdUnique;
            n.miss[l].txLoad := false;
            n.miss[l].step := MissSent;
          end;
          n.sb[b.d1.entry].waitMiss := true;
          n.sb[b.d1.entry].bound := true;
        end;
      end;
    end;
    clearDrain(n.d1);

    -- D0: tag copy 1 goes to the snoop lookup and the fill first
    clearDrain(n.d0);
    if b.d0.valid then
      if snoopIn = SnoopNone & !install then
        n.d1 := b.d0;
      else
        n.d0 := b.d0;
      end;
    end;

    -- C1: compare; a line that S2 is invalidating counts as invalid, and a hit
    -- that loses its data way replays
    clearLoad(n.c1);
    if b.c1.valid then
      alias l : b.c1.line do
        hit := b.lines[l].state != Invalid
               & !(b.s2.valid & b.s2.line = l & b.s2.final = Invalid);
        cover b.c1.tx & b.lines[l].state != Invalid & !hit "transactional load killed in C1";
        cover !LoadReplay | (b.c1.tx & refuse = RefuseLoad & b.s1.valid & b.s1.line = l)
          "snoop in S1 meets a replaying load";
        if hit & refuse = RefuseLoad then
          n.c1 := b.c1;
        elsif hit then
          if b.c1.tx & !abortNow then
            n.lines[l].r := true;
            markRead(n, l, b.lines[l].w, b.lines[l].data);
          end;
        elsif n.miss[l].valid then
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
    clearLoad(n.c0);
    if b.c0.valid then
      if install | n.c1.valid then
        n.c0 := b.c0;
      else
        n.c1 := b.c0;
      end;
    end;

    -- fill install at the end of the cycle
    if install then
      alias l : installLine; m : b.miss[installLine] do
        if m.grant = GrantExclusive then
          n.lines[l].state := Exclusive;
        else
          n.lines[l].state := Shared;
        end;
        n.lines[l].data := Fresh;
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
    end;

    -- COMP_ACK of an E grant waits for the stores bound to it
    for l : Line do
      if n.miss[l].valid & n.miss[l].step = MissInstalled
         & (n.miss[l].grant != GrantExclusive
            | !exists e : Entry do n.sb[e].valid & n.sb[e].line = l & n.sb[e].bound end) then
        clearMiss(n.miss[l]);
      end;
    end;

    -- core request
    if coreOp = CoreLoad then
      assert !n.c0.valid "load accepted while C0 is held";
      n.c0.valid := true;
      n.c0.line := coreLine;
      n.c0.tx := b.tx = TxActive;
    elsif coreOp = CoreStore then
      placed := false;
      for e : Entry do
        if n.sb[e].valid & n.sb[e].line = coreLine & !inDrain(b, e) then
          placed := true;
        end;
      end;
      if !placed then
        oldest := 0;
        for e : Entry do
          if n.sb[e].valid then oldest := oldest + 1; end;
        end;
        for e : Entry do
          if !placed & !n.sb[e].valid then
            placed := true;
            n.sb[e].valid := true;
            n.sb[e].line := coreLine;
            n.sb[e].tx := b.tx = TxActive;
            n.sb[e].age := oldest;
            n.sb[e].waitMiss := false;
            n.sb[e].bound := false;
          end;
        end;
      end;
      assert placed "store accepted without a store-buffer entry";
    elsif coreOp = CoreBegin then
      n.ctrl := CtrlBegin;
    elsif coreOp = CoreCommit then
      n.ctrl := CtrlCommit;
    end;

    -- D0 pick for the next cycle: the oldest entry that may drain
    if !n.d0.valid then
      for e : Entry do
        if n.sb[e].valid & !n.sb[e].waitMiss & !inDrain(n, e)
           & !exists o : Entry do
                n.sb[o].valid & n.sb[o].line = n.sb[e].line & n.sb[o].age < n.sb[e].age
              end
           & !exists o : Entry do
                n.sb[o].valid & !n.sb[o].waitMiss & !inDrain(n, o)
                & n.sb[o].age < n.sb[e].age
              end then
          n.d0.valid := true;
          n.d0.entry := e;
        end;
      end;
    end;

    -- transaction control
    if b.tx = TxCommit2 then
      for l : Line do
        if b.read[l] = ReadOverwritten | n.read[l] = ReadOverwritten then
          error "committed transaction read a value overwritten before its commit";
        end;
      end;
      assert !b.sawSpeculative "a snoop saw part of the commit as not yet written";
      for l : Line do
        if n.lines[l].w then
          publish(n, l);
          n.lines[l].data := Fresh;
        end;
        n.lines[l].r := false;
        n.lines[l].w := false;
        n.read[l] := Unread;
      end;
      if n.s3.valid & n.s3.data & !n.s3.fromEntry & n.s3.value = Spec then
        n.s3.value := Fresh;
      end;
      n.tx := TxIdle;
      n.ctrl := CtrlNone;
      n.sawCommitted := false;
    elsif b.tx = TxCommit1 then
      n.tx := TxCommit2;
    elsif commitReady(b) & !s1Conflict & !(b.s2.valid & b.s2.conflict) & !abortNow then
      cover b.s1.valid "commit starts with a snoop in S1";
      cover exists l : Line do b.lines[l].w end & exists l : Line do b.lines[l].r & !b.lines[l].w end
        "commit of reads and writes";
      cover forall l : Line do b.lines[l].w end "commit of two written lines";
      n.tx := TxCommit1;
    elsif b.ctrl = CtrlBegin & entryCount(b) = 0
          & !b.d0.valid & !b.d1.valid & !b.d2.valid then
      n.tx := TxActive;
      n.ctrl := CtrlNone;
      n.sawSpeculative := false;
    end;
    cover commitReady(b) & s1Conflict "commit held by a conflict in S1";

    -- ghost: a peer may write once an early SNP_INVAL has taken the line
    if b.s2.valid & b.s2.op = SnpInval & b.s2.early & !b.s2.conflict then
      if n.read[b.s2.line] = ReadCurrent then
        n.read[b.s2.line] := ReadOverwritten;
      end;
    end;

    -- abort edge
    if abortNow then
      cover b.d1.valid & b.sb[b.d1.entry].tx "abort with a transactional drain in D1";
      cover exists l : Line do b.clean[l].valid & b.clean[l].step = CleanRequested end
        "abort drops an unsent clean copy";
      assert !b.sawCommitted "abort after a snoop took committed data";
      for l : Line do
        if b.lines[l].w then
          assert b.memory[l] = Fresh "L2 lost the value from before the transaction";
          n.lines[l].state := Invalid;
          undefine n.lines[l].data;
        end;
        n.lines[l].r := false;
        n.lines[l].w := false;
        n.read[l] := Unread;
        if n.miss[l].valid then n.miss[l].txLoad := false; end;
        if n.clean[l].valid & n.clean[l].step = CleanRequested then
          clearClean(n.clean[l]);
          cover n.miss[l].valid & n.miss[l].step = MissHeld "abort drops a clean copy with a read held behind it";
          if AbortReleasesHeldRead & n.miss[l].valid & n.miss[l].step = MissHeld then
            n.miss[l].step := MissSent;
          end;
        end;
      end;
      for e : Entry do
        if n.sb[e].valid then
          assert n.sb[e].tx "plain store in the store buffer at an abort";
          undefine n.sb[e];
          n.sb[e].valid := false;
        end;
      end;
      clearDrain(n.d0);
      clearDrain(n.d1);
      clearDrain(n.d2);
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

    b := n;
  end;
end;

-- home node and the rest of the system, between clock edges

ruleset l : Line do

  -- one fill is installed at a time; it never overtakes a snoop of its line
  ruleset grant : Grant do
    rule "fill arrives"
      b.miss[l].valid & b.miss[l].step = MissSent & !snoopInFlight(b, l)
      & !(b.miss[l].op = RdUnique & grant = GrantShared)
      & !exists o : Line do b.miss[o].valid & b.miss[o].step = MissFilled end
    ==>
    begin
      b.miss[l].step := MissFilled;
      b.miss[l].grant := grant;
      b.memory[l] := Fresh;
      if grant = GrantExclusive then
        b.listed[l] := ListedOwner;
      else
        b.listed[l] := ListedSharer;
      end;
    end;
  end;

  rule "clean copy sent"
    b.clean[l].valid & b.clean[l].step = CleanRequested
  ==>
  begin
    b.clean[l].step := CleanSent;
  end;

  -- the home node writes the copy only while the block owns the line
  -- an entry that a snoop still reads is kept past its WB_ACK
  rule "write-back ack"
    b.clean[l].valid & b.clean[l].step = CleanSent
    & !(b.s2.valid & b.s2.line = l & b.s2.fromEntry)
    & !(b.s3.valid & b.s3.line = l & b.s3.fromEntry)
  ==>
  begin
    if b.listed[l] = ListedOwner then
      b.memory[l] := b.clean[l].data;
    end;
    if b.lines[l].state = Modified then
      assert b.memory[l] = b.lines[l].data "L2 differs from the line at the WR_CLEAN ack";
      b.lines[l].state := Exclusive;
    end;
    clearClean(b.clean[l]);
    if b.miss[l].valid & b.miss[l].step = MissHeld then
      b.miss[l].step := MissSent;
    end;
  end;

  rule "peer write"
    b.listed[l] = ListedNone & !snoopInFlight(b, l)
    & b.memory[l] = Fresh
    & !(b.miss[l].valid & (b.miss[l].step = MissFilled | b.miss[l].step = MissInstalled))
  ==>
  begin
    if b.lines[l].state != Invalid & !b.lines[l].w then
      b.lines[l].data := Stale;
    end;
    publish(b, l);
  end;

end;

-- properties

invariant "every copy holds the last committed write or its own transaction's write"
  forall l : Line do
    b.lines[l].state != Invalid
    -> (b.lines[l].w -> b.lines[l].data = Spec & b.lines[l].state = Modified)
       & (!b.lines[l].w -> b.lines[l].data = Fresh)
  end;

invariant "L2 holds the value from before the transaction of every written line"
  forall l : Line do
    b.lines[l].w -> b.memory[l] = Fresh & !b.clean[l].valid
  end;

invariant "read and write sets exist only in a transaction"
  b.tx = TxIdle
  -> forall l : Line do
       !b.lines[l].r & !b.lines[l].w & b.read[l] = Unread
     end;

invariant "the home node lists every owner"
  forall l : Line do
    (b.lines[l].state = Exclusive | b.lines[l].state = Modified)
    -> b.listed[l] = ListedOwner
  end;
