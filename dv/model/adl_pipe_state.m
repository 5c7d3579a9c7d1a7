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

  -- a data way lost to a client of higher priority
  Refusal : enum { RefuseNone, RefuseLoad, RefuseDrain };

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

function inDrain(s : Block; e : Entry) : boolean;
begin
  return (s.d0.valid & s.d0.entry = e) | (s.d1.valid & s.d1.entry = e)
         | (s.d2.valid & s.d2.entry = e);
end;

-- hooks of the shared parts

function lineValue(s : Block; l : Line) : Value;
begin
  return s.lines[l].data;
end;

procedure setLine(var n : Block; l : Line; value : Value);
begin
  n.lines[l].data := value;
end;

function snoopDataCurrent(s : SnoopStage) : boolean;
begin
  return s.value = Fresh;
end;

procedure commitSnoopData(var stage : SnoopStage);
begin
  if stage.value = Spec then stage.value := Fresh; end;
end;

-- the rows are taken from the line at the end of the S2 cycle
procedure readSnoopRows(var n : Block; l : Line);
begin
  n.s3.value := n.lines[l].data;
end;

procedure startSearch(var stage : LoadStage);
begin
end;

function victimEntry(l : Line) : boolean;
begin
  return false;
end;

procedure resetStages();
begin
  b.d2.valid := false;
end;
