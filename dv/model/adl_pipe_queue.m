-- one clock cycle with the core request, the snoop and the fill or victim
-- engine access of that cycle

ruleset coreOp : CoreOp; coreLine : Line; coreRow : Row; storeMask : StoreMask;
        snoopIn : SnoopIn; snoopLine : Line; engineWay : Way; victim : boolean do
  rule "cycle"
    -- a parameter that is not used takes one value
    (coreOp = CoreLoad | coreOp = CoreStore | snoopIn = SnoopNone | coreLine = snoopLine)
    & (snoopIn != SnoopNone | coreLine = snoopLine)
    & (coreOp = CoreStore | storeMask = 3)
    & (coreOp = CoreLoad | coreOp = CoreStore | isundefined(b.rowRow) | coreRow = b.rowRow)
    & (victim | (snoopIn = SnoopNone & fillWaiting(b))
       | forall l : Line do b.lines[l].state = Invalid | b.lines[l].way = engineWay end)
    -- core request
    & (coreOp = CoreNone
     | (coreOp = CoreLoad & b.ctrl = CtrlNone & b.tx != TxCommit1 & b.tx != TxCommit2)
     | (coreOp = CoreStore & b.ctrl = CtrlNone & b.tx != TxCommit1 & b.tx != TxCommit2
        & (entryCount(b) < StoreEntries
           | exists e : Entry do
               b.sb[e].valid & b.sb[e].line = coreLine & b.sb[e].row = coreRow & !b.sb[e].picked
             end))
     | (coreOp = CoreBegin & Transactions & b.ctrl = CtrlNone & b.tx = TxIdle)
     | (coreOp = CoreCommit & b.ctrl = CtrlNone & b.tx = TxActive)
     | (coreOp = CoreAbort & b.ctrl = CtrlNone & b.tx = TxActive))
    & snoopAllowed(snoopIn, snoopLine)
    -- victim: a clean or dirty line without R, W, MSHR or write-back entry,
    -- evicted for a line of another set index bit pattern, never in a fill
    -- cycle or from the first commit cycle on
    & (!victim
       | Victims & (snoopIn != SnoopNone | !fillWaiting(b))
         & b.tx != TxCommit1 & b.tx != TxCommit2
         & exists l : Line do
             b.lines[l].state != Invalid & b.lines[l].way = engineWay
             & !b.lines[l].r & !b.lines[l].w & !b.miss[l].valid & !b.clean[l].valid
             -- The judgement in the cycle before sees the busy ways of the cycle
             -- before that, so only a data read decided in S1 two cycles ago (now
             -- in S3) keeps the way. A dirty line also waits for a snoop of it that
             -- was in S1 at the judgement.
             & !(b.s3.valid & b.s3.data & !b.s3.fromEntry & b.s3.way = engineWay)
             & !(b.lines[l].state = Modified & b.s2.valid & b.s2.line = l)
           end)
  ==>
  var n : Block;
      install : boolean;
      installLine : Line;
      installWay : Way;
      conflictAbort : boolean;
      explicitAbort : boolean;
      abortNow : boolean;
      masked : boolean;
      s1Conflict : boolean;
      s1Victim : boolean;
      victimWrite : boolean;
      hit : boolean;
      state : Mesi;
      r : boolean;
      w : boolean;
      placed : boolean;
      oldest : Age;
      held : array [Way] of boolean;
      taken : array [Way] of boolean;
      s2Changes : boolean;
      s2Way : Way;
      victimLine : Line;
      loadHit : boolean;
      loadWay : Way;
      loadReads : boolean;
      loadStays : boolean;
      loadForwarded : array [Half] of boolean;
      loadExpect : array [Half] of Copy;
      reads : 0 .. QueueEntries;
      writes : 0 .. QueueEntries;
      wantsRead : boolean;
      wantsWrite : boolean;
      fromRow : boolean;
      issue : array [Entry] of boolean;
      drainReadWay : Way;
      drainReadRow : Row;
      drainReadValid : boolean;
      txMatch : boolean;
      plainMatch : boolean;
      target : Entry;
  begin
    n := b;
    masked := b.tx = TxCommit1 | b.tx = TxCommit2;

    findFill(snoopIn, install, installLine);
    if install then
      -- an upgrade overwrites its S way, a new line takes a way that no line holds
      if b.lines[installLine].state != Invalid then
        installWay := b.lines[installLine].way;
      else
        if exists l : Line do b.lines[l].state != Invalid & b.lines[l].way = engineWay end then
          return;
        end;
        installWay := engineWay;
      end;
    end;
    if victim then
      for l : Line do
        if b.lines[l].state != Invalid & b.lines[l].way = engineWay then
          victimLine := l;
        end;
      end;
    end;

    cover !Victims
          | (victim & exists e : Entry do b.sb[e].valid & b.sb[e].queued & b.sb[e].way = engineWay end)
          "victim of a way with a queued drain";

    -- a clean victim's way takes the first row of the new line in the
    -- invalidation cycle, unless the snoop data read has the way
    victimWrite := victim & b.lines[victimLine].state != Modified
                   & !snoopReadsWay(b, engineWay);
    cover !Victims | (victim & !victimWrite & b.lines[victimLine].state != Modified)
          "victim row write refused for a snoop data read";

    -- abort sources, masked from the first commit cycle on
    explicitAbort := coreOp = CoreAbort;
    conflictAbort := b.s2.valid & b.s2.conflict & b.tx = TxActive;
    abortNow := b.tx = TxActive & (explicitAbort | conflictAbort);

    -- S2 event: the registered snoop outcome changes a valid line
    s2Changes := b.s2.valid & b.lines[b.s2.line].state != Invalid;
    if s2Changes then s2Way := b.lines[b.s2.line].way; end;

    -- data ways held by the snoop data read and the fill or victim engine
    for v : Way do
      held[v] := false;
      taken[v] := false;
    end;
    for v : Way do
      if snoopReadsWay(b, v) then held[v] := true; end;
    end;
    if install then held[installWay] := true; end;
    if victim then held[engineWay] := true; end;

    -- C1 hit way: a line that S2 or a victim invalidates counts as invalid
    loadHit := false;
    if b.c1.valid then
      alias l : b.c1.line do
        loadHit := b.lines[l].state != Invalid
                   & !(b.s2.valid & b.s2.line = l & b.s2.final = Invalid)
                   & !(victim & b.lines[l].way = engineWay);
        if loadHit then loadWay := b.lines[l].way; end;
      end;
    end;

    -- queue issue: candidates from flops in age order, then masked by the
    -- load's hit way unless the drain is urgent and the load is not
    for e : Entry do issue[e] := false; end;
    reads := 0;
    writes := 0;
    drainReadValid := false;
    for age : Age do
      for e : Entry do
        if b.sb[e].valid & b.sb[e].age = age & b.sb[e].queued then
          alias entry : b.sb[e]; l : b.sb[e].line do
            wantsRead := !entry.haveRow & !(entry.mask[0] & entry.mask[1])
                         & (!RowAgeOrder | !olderOfRow(b, e));
            wantsWrite := (entry.haveRow | (entry.mask[0] & entry.mask[1]))
                          & !olderOfRow(b, e)
                          & !(entry.afterLoad & b.c1.valid & b.c1.line = l & b.c1.row = entry.row)
                          & !abortNow
                          & !(s2Changes & s2Way = entry.way);
            fromRow := wantsRead & b.rowValid & b.rowWay = entry.way & b.rowRow = entry.row;
            if fromRow & reads < QueueEntries then
              issue[e] := true;
              reads := reads + 1;
            elsif (wantsRead & reads < QueueEntries) | (wantsWrite & writes < QueueEntries) then
              if held[entry.way] then
                if entry.lost < UrgentAfter then n.sb[e].lost := entry.lost + 1; end;
                n.sb[e].urgentLosses := 0;
              elsif taken[entry.way] then
                -- an older drain has the way
              elsif loadHit & loadWay = entry.way
                    & (b.c1.replays = 2 | entry.lost < UrgentAfter) then
                if entry.lost < UrgentAfter then
                  n.sb[e].lost := entry.lost + 1;
                else
                  assert entry.urgentLosses < QueueEntries "an urgent drain keeps losing its way to loads";
                  n.sb[e].urgentLosses := entry.urgentLosses + 1;
                end;
              else
                issue[e] := true;
                taken[entry.way] := true;
                if wantsRead then
                  reads := reads + 1;
                  if !drainReadValid then
                    drainReadValid := true;
                    drainReadWay := entry.way;
                    drainReadRow := entry.row;
                  end;
                else
                  writes := writes + 1;
                end;
              end;
            end;
          end;
        end;
      end;
    end;

    -- C1 read: the row is read unless a higher client or an urgent drain has the way
    loadReads := false;
    if loadHit then
      if held[loadWay] | taken[loadWay] then
        if taken[loadWay] then
          assert b.c1.replays < 2 "a load that has replayed twice loses its way to a drain";
        end;
      else
        loadReads := true;
      end;
    end;
    loadStays := loadHit & !loadReads;
    cover loadHit & taken[loadWay] & b.c1.replays = 1 "load loses its way to an urgent drain twice";
    cover QueueEntries = 1
          | (loadHit & b.c1.replays = 2 & loadReads
             & exists e : Entry do b.sb[e].valid & b.sb[e].queued & b.sb[e].way = loadWay end)
          "load that replayed twice goes ahead of a queued drain";

    -- store-buffer search of the load, taken in its first C1 cycle and kept
    if b.c1.valid then
      if b.c1.searched then
        loadForwarded := b.c1.forwarded;
        loadExpect := b.c1.expect;
      else
        for h : Half do
          loadForwarded[h] := exists e : Entry do
                                b.sb[e].valid & b.sb[e].line = b.c1.line & b.sb[e].row = b.c1.row
                                & b.sb[e].mask[h]
                              end;
          undefine loadExpect[h];
          if !loadForwarded[h] then loadExpect[h] := Current; end;
        end;
      end;
    end;

    -- drain reads and writes of the cycle
    for e : Entry do
      if issue[e] then
        alias entry : b.sb[e]; l : b.sb[e].line do
          if !entry.haveRow & !(entry.mask[0] & entry.mask[1]) then
            n.sb[e].haveRow := true;
            for h : Half do
              if !entry.mask[h] then n.sb[e].merged[h] := Current; end;
            end;
            cover QueueEntries = 1
                  | (b.rowValid & b.rowWay = entry.way & b.rowRow = entry.row
                     & exists o : Entry do
                         o != e & b.sb[o].valid & b.sb[o].queued & b.sb[o].line = l & b.sb[o].row = entry.row
                       end)
                  "row taken from the row buffer with another entry of its row queued";
          else
            assert (b.lines[l].state = Exclusive | b.lines[l].state = Modified)
                   & b.lines[l].way = entry.way "queued write to a line not held in E or M";
            assert !olderOfRow(b, e) "two entries of one row are written out of age order";
            if entry.tx then
              assert b.tx = TxActive "transactional drain writes outside its transaction";
            end;
            for h : Half do
              if entry.mask[h] then
                assert entry.own[h] = Latest
                       | exists o : Entry do
                           b.sb[o].valid & b.sb[o].line = l & b.sb[o].row = entry.row
                           & b.sb[o].mask[h] & b.sb[o].age > entry.age
                         end "drain writes a store over a later store to its bytes";
              else
                assert entry.merged[h] = Current "drain writes back an old copy of bytes it did not store";
              end;
            end;
            cover b.s1.valid & b.s1.line = l & !entry.tx "plain queued write in the S1 cycle of its line";
            cover QueueEntries = 1
                  | exists o : Entry do
                      o != e & b.sb[o].valid & b.sb[o].queued & b.sb[o].line = l & b.sb[o].row = entry.row
                    end
                  "queued write with a younger entry of its row queued";
            n.lines[l].state := Modified;
            for h : Half do
              if entry.mask[h] then
                overwriteRow(n, entry.way, entry.row, h);
                if b.c1.valid & b.c1.line = l & b.c1.row = entry.row & !loadForwarded[h] then
                  loadExpect[h] := Old;
                end;
                if entry.tx then
                  n.lines[l].data[entry.row][h] := Spec;
                else
                  n.lines[l].data[entry.row][h] := Fresh;
                end;
              end;
            end;
            if entry.tx then
              n.lines[l].w := true;
            else
              publish(n, l);
            end;
            freeEntry(n, e);
          end;
        end;
      end;
    end;

    -- row buffer: the load's row, else the oldest drain read from the macro
    if loadReads then
      n.rowValid := true;
      n.rowWay := loadWay;
      n.rowRow := b.c1.row;
    elsif drainReadValid then
      n.rowValid := true;
      n.rowWay := drainReadWay;
      n.rowRow := drainReadRow;
    end;

    snoopRespond(n);

    -- S2 also cancels the queued drains of the way it changes
    snoopUpdate(n);
    if s2Changes then
      cover exists e : Entry do b.sb[e].valid & b.sb[e].queued & b.sb[e].way = s2Way end
            "queued drain cancelled by S2";
      cancelWay(n, s2Way);
    end;

    -- S1: compare with MESI, R and W and match the loads and drains in flight
    s1Conflict := false;
    clearSnoop(n.s2);
    if b.s1.valid then
      alias s : b.s1; l : b.s1.line do
        state := b.lines[l].state;
        r := b.lines[l].r | (b.c1.valid & b.c1.tx & b.c1.line = l);
        w := b.lines[l].w;
        -- queued drains of a way that the victim invalidates in this cycle
        -- are cancelled in it, so they never write
        s1Victim := victim & state != Invalid & b.lines[l].way = engineWay;
        txMatch := false;
        plainMatch := false;
        for e : Entry do
          if b.sb[e].valid & b.sb[e].line = l
             & ((b.sb[e].queued & !(VictimMasksMatch & s1Victim))
                | (b.d1.valid & b.d1.entry = e)) then
            if b.sb[e].tx then txMatch := true; else plainMatch := true; end;
          end;
        end;
        cover !Victims
              | (s1Victim & state = Exclusive
                 & exists e : Entry do b.sb[e].valid & b.sb[e].queued & b.sb[e].line = l end)
              "snoop in S1 of a clean victim with a queued drain";
        cover !Victims | (s1Victim & state = Modified) "snoop in S1 of a dirty victim";
        w := w | txMatch;
        if b.tx != TxActive then
          cover !Transactions | masked & w "snoop sees a written line as committed";
        end;
        snoopLookup(n, state, r, w, state = Modified | (PlainSnoopMatch & plainMatch));
        if state != Invalid then n.s2.way := b.lines[l].way; end;

        -- the data read starts in S2 and finds the way as this cycle leaves it
        if n.s2.data & !n.s2.fromEntry then
          n.s2.value := n.lines[l].data;
          n.s2.otherLine := victimWrite & engineWay = n.s2.way;
        end;
        s1Conflict := n.s2.conflict;
        cover plainMatch & state = Exclusive & s.op = SnpInval "plain match makes a snoop of an E line take data";
        cover !Transactions | r & !w & s.op = SnpInval & !b.lines[l].r "conflict found by a load match in S1";
        cover !Transactions | txMatch & !b.lines[l].w "conflict found by a drain match in S1";
      end;
    end;

    snoopArrive(n, snoopIn, snoopLine);

    -- victim invalidation: a dirty line is copied into a write-back entry, which
    -- holds a miss of the line from this cycle on
    if victim then
      alias l : victimLine do
        cancelWay(n, engineWay);
        for r : Row do
          for h : Half do overwriteRow(n, engineWay, r, h); end;
        end;
        if n.rowValid & n.rowWay = engineWay then n.rowValid := false; end;
        if n.lines[l].state = Modified then
          n.clean[l].valid := true;
          n.clean[l].step := CleanRequested;
          n.clean[l].evict := true;
          n.clean[l].data := lineValue(n, l);
          assert n.clean[l].data = Fresh "victim copy of an old value";
        end;
        clearLine(n.lines[l]);
      end;
    end;

    -- D1: compare, with the S2 and victim events of this cycle applied, then
    -- enter the queue, ask for a clean copy or miss
    if b.d1.valid then
      alias entry : b.sb[b.d1.entry]; l : b.sb[b.d1.entry].line; e : b.d1.entry do
        state := b.lines[l].state;
        if D1SeesEvents then
          if b.s2.valid & b.s2.line = l & state != Invalid then
            if b.s2.final = Invalid then state := Invalid; else state := Shared; end;
          end;
          if victim & state != Invalid & b.lines[l].way = engineWay then
            state := Invalid;
          end;
        end;
        cover state != b.lines[l].state "D1 compare applies an event of its cycle";
        if n.clean[l].valid then
          n.sb[e].bound := false;
        elsif entry.tx & state = Modified & !b.lines[l].w then
          n.clean[l].valid := true;
          n.clean[l].step := CleanRequested;
          n.clean[l].evict := false;
          assert lineValue(b, l) = Fresh "clean copy of an old or speculative value";
          n.clean[l].data := Fresh;
        elsif state = Exclusive | state = Modified then
          assert queuedCount(b) < QueueEntries "D1 hit found the queue full";
          n.sb[e].queued := true;
          n.sb[e].way := b.lines[l].way;
          n.sb[e].haveRow := false;
          n.sb[e].lost := 0;
          n.sb[e].urgentLosses := 0;
        else
          drainMiss(n, e);
        end;
      end;
    end;

    -- D0 reads copy 1 only while the room at the start of the cycle exceeds
    -- the entries in D1
    cover QueueEntries >= StoreEntries
          | (b.d0.valid & snoopIn = SnoopNone & !install & !d0Room(b))
          "D0 holds its tag read for queue room";
    drainAdvance(n, snoopIn, install, d0Room(b));

    -- C1: a hit reads its row or replays, a miss goes to the MSHR
    clearLoad(n.c1);
    if b.c1.valid then
      alias l : b.c1.line do
        cover !Transactions | b.c1.tx & b.lines[l].state != Invalid & !loadHit "transactional load killed in C1";
        if loadHit & !loadReads then
          n.c1 := b.c1;
          if b.c1.replays < 2 then n.c1.replays := b.c1.replays + 1; end;
          n.c1.searched := true;
          n.c1.forwarded := loadForwarded;
          n.c1.expect := loadExpect;
        elsif loadHit then
          for h : Half do
            if !loadForwarded[h] then
              assert loadExpect[h] = Current "load returns a store accepted after it";
              assert b.lines[l].data[b.c1.row][h] = Fresh
                     | (b.lines[l].data[b.c1.row][h] = Spec & b.c1.tx & b.lines[l].w)
                     "load returns an old value";
            end;
          end;
          if b.c1.tx & !abortNow then
            n.lines[l].r := true;
            markRead(n, l, b.lines[l].w, Fresh);
          end;
        else
          loadMiss(n);
        end;
      end;
    end;

    loadAdvance(n, install);

    -- fill install into the way the engine holds
    if install then
      assert !snoopReadsWay(b, installWay) "fill writes a way that a snoop data read holds";
      cancelWay(n, installWay);
      for r : Row do
        for h : Half do overwriteRow(n, installWay, r, h); end;
      end;
      if n.rowValid & n.rowWay = installWay then n.rowValid := false; end;
      n.lines[installLine].way := installWay;
      installFill(n, installLine, abortNow);
    end;
    ackFills(n);

    -- core request
    if coreOp = CoreLoad then
      if n.c0.valid then
        -- C0 is held, so the core offers the load again
        return;
      end;
      n.c0.valid := true;
      n.c0.line := coreLine;
      n.c0.row := coreRow;
      n.c0.tx := b.tx = TxActive;
    elsif coreOp = CoreStore then
      placed := false;
      for e : Entry do
        if n.sb[e].valid & n.sb[e].line = coreLine & n.sb[e].row = coreRow & !n.sb[e].picked then
          placed := true;
          target := e;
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
            target := e;
            n.sb[e].valid := true;
            n.sb[e].line := coreLine;
            n.sb[e].row := coreRow;
            n.sb[e].tx := b.tx = TxActive;
            n.sb[e].age := oldest;
            n.sb[e].waitMiss := false;
            n.sb[e].bound := false;
            n.sb[e].picked := false;
            n.sb[e].queued := false;
            n.sb[e].afterLoad := false;
            n.sb[e].mask[0] := false;
            n.sb[e].mask[1] := false;
          end;
        end;
      end;
      assert placed "store accepted without a store-buffer entry";
      for h : Half do
        if (h = 0 & storeMask != 2) | (h = 1 & storeMask != 1) then
          for o : Entry do
            if n.sb[o].valid & n.sb[o].line = coreLine & n.sb[o].row = coreRow & n.sb[o].mask[h] then
              n.sb[o].own[h] := Superseded;
            end;
          end;
          n.sb[target].mask[h] := true;
          n.sb[target].own[h] := Latest;
        end;
      end;
      if loadStays & b.c1.line = coreLine & b.c1.row = coreRow then
        n.sb[target].afterLoad := true;
      end;
    elsif coreOp = CoreBegin then
      n.ctrl := CtrlBegin;
    elsif coreOp = CoreCommit then
      n.ctrl := CtrlCommit;
    end;

    -- the search of a load that has left C1 no longer holds younger entries
    if !loadStays then
      for e : Entry do
        if n.sb[e].valid then n.sb[e].afterLoad := false; end;
      end;
    end;

    -- D0 pick for the next cycle: the oldest entry that may drain
    if !n.d0.valid then
      for e : Entry do
        if n.sb[e].valid & !n.sb[e].waitMiss & !inDrain(n, e)
           & !exists o : Entry do
                n.sb[o].valid & !n.sb[o].waitMiss & !inDrain(n, o)
                & n.sb[o].age < n.sb[e].age
              end then
          n.d0.valid := true;
          n.d0.entry := e;
          n.sb[e].picked := true;
        end;
      end;
    end;

    cover !Transactions | (b.tx = TxCommit1 & exists l : Line do b.lines[l].w end) "commit of written lines";
    cover !Transactions | (abortNow & forall e : Entry do b.sb[e].valid & b.sb[e].queued end)
          "abort with a full queue";

    -- transaction control
    if b.tx = TxCommit2 then
      commitWrites(n);
      -- and the rows that S1 took in this cycle
      if n.s2.valid & n.s2.data & !n.s2.fromEntry then commitSnoopData(n.s2); end;
    elsif b.tx = TxCommit1 then
      n.tx := TxCommit2;
    elsif commitReady(b) & !s1Conflict & !(b.s2.valid & b.s2.conflict) & !abortNow then
      n.tx := TxCommit1;
    elsif b.ctrl = CtrlBegin & entryCount(b) = 0 & !b.d0.valid & !b.d1.valid then
      n.tx := TxActive;
      n.ctrl := CtrlNone;
      n.sawSpeculative := false;
    end;

    earlyInvalidate(n);

    -- abort edge: the store buffer empties, which cancels the whole queue
    if abortNow then
      assert !b.sawCommitted "abort after a snoop took committed data";
      for l : Line do
        if n.lines[l].w then
          assert b.memory[l] = Fresh "L2 lost the value from before the transaction";
          clearLine(n.lines[l]);
        end;
        n.lines[l].r := false;
        n.read[l] := Unread;
        if n.miss[l].valid then n.miss[l].txLoad := false; end;
        if n.clean[l].valid & n.clean[l].step = CleanRequested & !n.clean[l].evict then
          clearClean(n.clean[l]);
          if AbortReleasesHeldRead & n.miss[l].valid & n.miss[l].step = MissHeld then
            n.miss[l].step := MissSent;
          end;
        end;
      end;
      abortStores(n);
    end;

    b := n;
  end;
end;

-- properties

invariant "every copy holds the last committed write or its own transaction's write"
  forall l : Line do
    b.lines[l].state != Invalid
    -> (b.lines[l].w -> b.lines[l].state = Modified & lineValue(b, l) != Stale)
       & (!b.lines[l].w -> lineValue(b, l) = Fresh)
  end;

invariant "snoop data holds only rows of the snooped line"
  (b.s2.valid & b.s2.data & !b.s2.fromEntry -> !b.s2.otherLine)
  & (b.s3.valid & b.s3.data & !b.s3.fromEntry -> !b.s3.otherLine);

invariant "two valid lines never share a way"
  forall l : Line do forall o : Line do
    (l != o & b.lines[l].state != Invalid & b.lines[o].state != Invalid)
    -> b.lines[l].way != b.lines[o].way
  end end;
