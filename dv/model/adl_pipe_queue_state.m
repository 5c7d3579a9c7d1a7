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
  VictimMasksMatch : true;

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

  -- bytes of a store, against later stores of the core to the same bytes
  StoreValue : enum { Latest, Superseded };
  -- bytes copied from a row, against later writes of that row
  Copy : enum { Current, Old };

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
    -- ghost: a row read from the way holds the line that replaces a victim
    otherLine : boolean;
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

-- the snoop data read holds its way in S2 and S3, one row a cycle
function snoopReadsWay(s : Block; w : Way) : boolean;
begin
  return (s.s2.valid & s.s2.data & !s.s2.fromEntry & s.s2.way = w)
         | (s.s3.valid & s.s3.data & !s.s3.fromEntry & s.s3.way = w);
end;

function inDrain(s : Block; e : Entry) : boolean;
begin
  return (s.d0.valid & s.d0.entry = e) | (s.d1.valid & s.d1.entry = e) | s.sb[e].queued;
end;

-- occupied queue slots
function queuedCount(s : Block) : 0 .. StoreEntries;
var count : 0 .. StoreEntries;
begin
  count := 0;
  for e : Entry do
    if s.sb[e].valid & s.sb[e].queued then count := count + 1; end;
  end;
  return count;
end;

function d0Room(s : Block) : boolean;
begin
  if s.d1.valid then
    return queuedCount(s) + 1 < QueueEntries;
  else
    return queuedCount(s) < QueueEntries;
  end;
end;

function olderOfRow(s : Block; e : Entry) : boolean;
begin
  return exists o : Entry do
           s.sb[o].valid & s.sb[o].line = s.sb[e].line & s.sb[o].row = s.sb[e].row
           & s.sb[o].age < s.sb[e].age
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

-- hooks of the shared parts

function snoopDataCurrent(s : SnoopStage) : boolean;
begin
  return forall r : Row do forall h : Half do s.value[r][h] = Fresh end end;
end;

procedure commitSnoopData(var stage : SnoopStage);
begin
  for r : Row do
    for h : Half do
      if stage.value[r][h] = Spec then stage.value[r][h] := Fresh; end;
    end;
  end;
end;

-- the rows were taken at the end of S1, and nothing writes the way while they are read
procedure readSnoopRows(var n : Block; l : Line);
begin
end;

procedure startSearch(var stage : LoadStage);
begin
  stage.replays := 0;
  stage.searched := false;
end;

function victimEntry(l : Line) : boolean;
begin
  return b.clean[l].evict;
end;

procedure resetStages();
begin
  b.rowValid := false;
end;
