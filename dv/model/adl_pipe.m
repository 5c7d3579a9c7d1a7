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
    & snoopAllowed(snoopIn, snoopLine)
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
    findFill(snoopIn, install, installLine);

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

    snoopRespond(n);
    snoopUpdate(n);

    -- S1: compare with MESI, R and W and match the loads and drains in flight
    s1Conflict := false;
    clearSnoop(n.s2);
    if b.s1.valid then
      alias s : b.s1; l : b.s1.line do
        state := b.lines[l].state;
        r := b.lines[l].r | (b.c1.valid & b.c1.tx & b.c1.line = l);
        w := b.lines[l].w;
        if d2Writes & b.sb[b.d2.entry].line = l then
          state := Modified;
          w := w | b.sb[b.d2.entry].tx;
        end;
        if b.tx != TxActive then
          cover masked & w "snoop sees a written line as committed";
        end;
        snoopLookup(n, state, r, w, state = Modified);
        s1Conflict := n.s2.conflict;
        cover r & !w & s.op = SnpInval & !b.lines[l].r "conflict found by a load match in S1";
        cover w & !b.lines[l].w "conflict found by a drain match in S1";
      end;
    end;

    snoopArrive(n, snoopIn, snoopLine);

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
        else
          drainMiss(n, b.d1.entry);
        end;
      end;
    end;

    drainAdvance(n, snoopIn, install, true);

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
        else
          loadMiss(n);
        end;
      end;
    end;

    loadAdvance(n, install);
    if install then
      installFill(n, installLine, abortNow);
    end;
    ackFills(n);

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
      commitWrites(n);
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

    earlyInvalidate(n);

    -- abort edge
    if abortNow then
      cover b.d1.valid & b.sb[b.d1.entry].tx "abort with a transactional drain in D1";
      cover exists l : Line do b.clean[l].valid & b.clean[l].step = CleanRequested end
        "abort drops an unsent clean copy";
      assert !b.sawCommitted "abort after a snoop took committed data";
      for l : Line do
        if b.lines[l].w then
          assert b.memory[l] = Fresh "L2 lost the value from before the transaction";
          clearLine(n.lines[l]);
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
      clearDrain(n.d2);
      abortStores(n);
    end;

    b := n;
  end;
end;

-- properties

invariant "every copy holds the last committed write or its own transaction's write"
  forall l : Line do
    b.lines[l].state != Invalid
    -> (b.lines[l].w -> b.lines[l].data = Spec & b.lines[l].state = Modified)
       & (!b.lines[l].w -> b.lines[l].data = Fresh)
  end;

