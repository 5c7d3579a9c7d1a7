const
  LineCount : 1;
  RowCount : 2;
  WayCount : 2;
  StoreEntries : 2;
  QueueEntries : 2;

  -- lost cycles after which a queued drain goes ahead of a load that has not
  -- replayed twice
  UrgentAfter : 4;

  -- an abort that drops an unsent clean copy releases the read held behind it
  AbortReleasesHeldRead : true;

  -- rules of the drain queue, turned off only in the broken configurations
  RowAgeOrder : true;
  PlainSnoopMatch : true;
  D1SeesEvents : true;

  -- reductions for the run of make model
  SharedSnoops : true;
  Victims : true;
  Transactions : true;

type
  Line : scalarset(LineCount);
  Row : scalarset(RowCount);
  Way : scalarset(WayCount);
  Entry : scalarset(StoreEntries);
  Half : 0 .. 1;
  Age : 0 .. StoreEntries - 1;
  Lost : 0 .. UrgentAfter;
  Replays : 0 .. 2;
  StoreMask : 1 .. 3;

  -- Fresh is the last committed write, Spec a store of the open transaction
  Value : enum { Stale, Fresh, Spec };
  -- bytes of a store, against later stores of the core to the same bytes
  StoreValue : enum { Latest, Superseded };
  -- bytes copied from a row, against later writes of that row
  Copy : enum { Current, Old };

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

  -- ghost record of what the open transaction read
  ReadMark : enum { Unread, ReadCurrent, ReadOverwritten };

  LineState : record
    state : Mesi;
    r : boolean;
    w : boolean;
    way : Way;
    data : array [Row] of array [Half] of Value;
  end;

  StoreEntry : record
    valid : boolean;
    line : Line;
    row : Row;
    tx : boolean;
    age : Age;
    waitMiss : boolean;
    bound : boolean;
    mask : array [Half] of boolean;
    own : array [Half] of StoreValue;
    -- picked once by D0, so no later store merges into it
    picked : boolean;
    -- drain queue
    queued : boolean;
    way : Way;
    haveRow : boolean;
    merged : array [Half] of Copy;
    lost : Lost;
    -- ghost: cycles lost to loads while urgent
    urgentLosses : 0 .. QueueEntries;
    -- written after the search of the load in C1 of its row
    afterLoad : boolean;
  end;

  DrainStage : record
    valid : boolean;
    entry : Entry;
  end;

  LoadStage : record
    valid : boolean;
    line : Line;
    row : Row;
    tx : boolean;
    replays : Replays;
    searched : boolean;
    forwarded : array [Half] of boolean;
    -- ghost: the row bytes the load must return
    expect : array [Half] of Copy;
  end;

  SnoopStage : record
    valid : boolean;
    line : Line;
    op : SnpOp;
    final : Mesi;
    data : boolean;
    fromEntry : boolean;
    way : Way;
    value : array [Row] of array [Half] of Value;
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

  -- write-back entry: a clean copy (WR_CLEAN) or a dirty victim (WR_BACK)
  Clean : record
    valid : boolean;
    step : CleanStep;
    data : Value;
    evict : boolean;
  end;

  Block : record
    lines : array [Line] of LineState;
    sb : array [Entry] of StoreEntry;
    d0 : DrainStage;
    d1 : DrainStage;
    c0 : LoadStage;
    c1 : LoadStage;
    s1 : SnoopStage;
    s2 : SnoopStage;
    s3 : SnoopStage;
    miss : array [Line] of Miss;
    clean : array [Line] of Clean;
    rowValid : boolean;
    rowWay : Way;
    rowRow : Row;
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

procedure clearLine(var line : LineState);
begin
  undefine line;
  line.state := Invalid;
  line.r := false;
  line.w := false;
end;

-- back to the store buffer with the store's own bytes, for a retry from D0
procedure cancelQueued(var entry : StoreEntry);
begin
  entry.queued := false;
  undefine entry.way;
  undefine entry.haveRow;
  undefine entry.merged;
  undefine entry.lost;
  undefine entry.urgentLosses;
end;

procedure cancelWay(var n : Block; w : Way);
begin
  for e : Entry do
    if n.sb[e].valid & n.sb[e].queued then
      if n.sb[e].way = w then cancelQueued(n.sb[e]); end;
    end;
  end;
end;

-- a write of the way: row copies taken from it before are old
procedure overwriteRow(var n : Block; w : Way; r : Row; h : Half);
begin
  for e : Entry do
    if n.sb[e].valid & n.sb[e].queued then
      if n.sb[e].way = w & n.sb[e].row = r & n.sb[e].haveRow & !n.sb[e].mask[h] then
        n.sb[e].merged[h] := Old;
      end;
    end;
  end;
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
  return (s.d0.valid & s.d0.entry = e) | (s.d1.valid & s.d1.entry = e) | s.sb[e].queued;
end;

-- entries in D0, D1 and the queue
function drainCount(s : Block) : 0 .. StoreEntries;
var count : 0 .. StoreEntries;
begin
  count := 0;
  for e : Entry do
    if s.sb[e].valid & inDrain(s, e) then count := count + 1; end;
  end;
  return count;
end;

function olderOfRow(s : Block; e : Entry) : boolean;
begin
  return exists o : Entry do
           s.sb[o].valid & s.sb[o].line = s.sb[e].line & s.sb[o].row = s.sb[e].row
           & s.sb[o].age < s.sb[e].age
         end;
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

function lineValue(s : Block; l : Line) : Value;
begin
  if forall r : Row do forall h : Half do s.lines[l].data[r][h] = Fresh end end then
    return Fresh;
  elsif exists r : Row do exists h : Half do s.lines[l].data[r][h] = Stale end end then
    return Stale;
  else
    return Spec;
  end;
end;

procedure setLine(var n : Block; l : Line; value : Value);
begin
  for r : Row do
    for h : Half do n.lines[l].data[r][h] := value; end;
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
  clearLoad(b.c0);
  clearLoad(b.c1);
  clearSnoop(b.s1);
  clearSnoop(b.s2);
  clearSnoop(b.s3);
  b.rowValid := false;
  b.tx := TxIdle;
  b.ctrl := CtrlNone;
  b.sawSpeculative := false;
  b.sawCommitted := false;
end;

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
    -- home node: one snoop per line at a time, only to a listed holder, never
    -- between a fill and its COMP_ACK
    & (snoopIn = SnoopNone
       | (!snoopInFlight(b, snoopLine)
          & !(b.miss[snoopLine].valid
              & (b.miss[snoopLine].step = MissFilled | b.miss[snoopLine].step = MissInstalled))
          & ((SharedSnoops & b.listed[snoopLine] = ListedOwner)
             | (snoopIn = SnoopInval & b.listed[snoopLine] != ListedNone))))
    -- victim: a clean or dirty line without R, W, MSHR, write-back entry or
    -- snoop, evicted for a line of another set index bit pattern, never in a
    -- fill cycle or from the first commit cycle on
    & (!victim
       | Victims & (snoopIn != SnoopNone | !fillWaiting(b))
         & b.tx != TxCommit1 & b.tx != TxCommit2
         & exists l : Line do
             b.lines[l].state != Invalid & b.lines[l].way = engineWay
             & !b.lines[l].r & !b.lines[l].w & !b.miss[l].valid & !b.clean[l].valid
             & !snoopInFlight(b, l)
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
    if b.s3.valid & b.s3.data & !b.s3.fromEntry then
      held[b.s3.way] := true;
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
    cover loadHit & b.c1.replays = 2 & loadReads
          & exists e : Entry do b.sb[e].valid & b.sb[e].queued & b.sb[e].way = loadWay end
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
            cover b.rowValid & b.rowWay = entry.way & b.rowRow = entry.row
                  & exists o : Entry do
                      o != e & b.sb[o].valid & b.sb[o].queued & b.sb[o].line = l & b.sb[o].row = entry.row
                    end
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
            cover exists o : Entry do
                    o != e & b.sb[o].valid & b.sb[o].queued & b.sb[o].line = l & b.sb[o].row = entry.row
                  end "queued write with a younger entry of its row queued";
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

    -- S3: SNP_RSP, and the data rows read from where S1 found the line
    if b.s3.valid then
      alias s : b.s3; l : b.s3.line do
        if s.data then
          if s.fromEntry then
            assert b.clean[l].valid "snoop data from a freed write-back entry";
            assert b.clean[l].data = Fresh "snoop data from the write-back entry is old";
          else
            assert forall r : Row do forall h : Half do s.value[r][h] = Fresh end end
                   "snoop data from the line is old or speculative";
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

    -- S2: the registered outcome changes the line at the end of the cycle,
    -- and the queued drains of its way are cancelled
    n.s3 := b.s2;
    if b.s2.valid then
      alias s : b.s2; l : b.s2.line do
        if s.data & !s.fromEntry then
          n.s3.value := n.lines[l].data;
        end;
        if s2Changes then
          cover exists e : Entry do b.sb[e].valid & b.sb[e].queued & b.sb[e].way = s2Way end
                "queued drain cancelled by S2";
          cancelWay(n, s2Way);
        end;
        if s.final = Invalid then
          clearLine(n.lines[l]);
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
        txMatch := false;
        plainMatch := false;
        for e : Entry do
          if b.sb[e].valid & b.sb[e].line = l
             & (b.sb[e].queued | (b.d1.valid & b.d1.entry = e)) then
            if b.sb[e].tx then txMatch := true; else plainMatch := true; end;
          end;
        end;
        w := w | txMatch;
        -- from the first commit cycle the sets are seen as clear
        if b.tx != TxActive then
          cover !Transactions | masked & w "snoop sees a written line as committed";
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
        if state != Invalid then next.way := b.lines[l].way; end;
        if w then
          next.final := Invalid;
          next.data := false;
          n.sawSpeculative := true;
        elsif state = Invalid then
          next.final := Invalid;
          next.data := b.clean[l].valid;
          next.fromEntry := b.clean[l].valid;
        else
          next.data := state = Modified | (PlainSnoopMatch & plainMatch);
          if s.op = SnpShared & !next.conflict then
            next.final := Shared;
          else
            next.final := Invalid;
          end;
        end;
        s1Conflict := next.conflict;
        cover plainMatch & state = Exclusive & s.op = SnpInval "plain match makes a snoop of an E line take data";
        cover !Transactions | r & !w & s.op = SnpInval & !b.lines[l].r "conflict found by a load match in S1";
        cover !Transactions | txMatch & !b.lines[l].w "conflict found by a drain match in S1";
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
          n.sb[e].queued := true;
          n.sb[e].way := b.lines[l].way;
          n.sb[e].haveRow := false;
          n.sb[e].lost := 0;
          n.sb[e].urgentLosses := 0;
        elsif b.miss[l].valid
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
        n.c1.replays := 0;
        n.c1.searched := false;
      end;
    end;

    -- fill install at the end of the cycle, into the way the engine holds
    if install then
      alias l : installLine; m : b.miss[installLine] do
        cancelWay(n, installWay);
        for r : Row do
          for h : Half do overwriteRow(n, installWay, r, h); end;
        end;
        if n.rowValid & n.rowWay = installWay then n.rowValid := false; end;
        if m.grant = GrantExclusive then
          n.lines[l].state := Exclusive;
        else
          n.lines[l].state := Shared;
        end;
        n.lines[l].way := installWay;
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

    -- D0 pick for the next cycle: the oldest entry that may drain, while the
    -- queue can take every entry in D0 and D1 and the new one
    if !n.d0.valid & drainCount(n) < QueueEntries then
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
        for r : Row do
          for h : Half do
            if n.s3.value[r][h] = Spec then n.s3.value[r][h] := Fresh; end;
          end;
        end;
      end;
      n.tx := TxIdle;
      n.ctrl := CtrlNone;
      n.sawCommitted := false;
    elsif b.tx = TxCommit1 then
      n.tx := TxCommit2;
    elsif commitReady(b) & !s1Conflict & !(b.s2.valid & b.s2.conflict) & !abortNow then
      n.tx := TxCommit1;
    elsif b.ctrl = CtrlBegin & entryCount(b) = 0 & !b.d0.valid & !b.d1.valid then
      n.tx := TxActive;
      n.ctrl := CtrlNone;
      n.sawSpeculative := false;
    end;

    -- ghost: a peer may write once an early SNP_INVAL has taken the line
    if b.s2.valid & b.s2.op = SnpInval & b.s2.early & !b.s2.conflict then
      if n.read[b.s2.line] = ReadCurrent then
        n.read[b.s2.line] := ReadOverwritten;
      end;
    end;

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

  rule "write-back sent"
    b.clean[l].valid & b.clean[l].step = CleanRequested
  ==>
  begin
    b.clean[l].step := CleanSent;
  end;

  -- the home node writes the copy only while the block owns the line, and a
  -- WR_BACK removes it from the directory; an entry that a snoop still reads
  -- is kept past its WB_ACK
  rule "write-back ack"
    b.clean[l].valid & b.clean[l].step = CleanSent
    & !(b.s2.valid & b.s2.line = l & b.s2.fromEntry)
    & !(b.s3.valid & b.s3.line = l & b.s3.fromEntry)
  ==>
  begin
    if b.listed[l] = ListedOwner then
      b.memory[l] := b.clean[l].data;
      if b.clean[l].evict then b.listed[l] := ListedNone; end;
    end;
    if b.lines[l].state = Modified & !b.clean[l].evict then
      assert b.memory[l] = lineValue(b, l) "L2 differs from the line at the WR_CLEAN ack";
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
      setLine(b, l, Stale);
    end;
    publish(b, l);
  end;

end;

-- properties

invariant "every copy holds the last committed write or its own transaction's write"
  forall l : Line do
    b.lines[l].state != Invalid
    -> (b.lines[l].w -> b.lines[l].state = Modified & lineValue(b, l) != Stale)
       & (!b.lines[l].w -> lineValue(b, l) = Fresh)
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

invariant "two valid lines never share a way"
  forall l : Line do forall o : Line do
    (l != o & b.lines[l].state != Invalid & b.lines[o].state != Invalid)
    -> b.lines[l].way != b.lines[o].way
  end end;
