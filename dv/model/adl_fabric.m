const
  CacheCount : 2;
  LineCount : 2;

  -- credits each L1 holds, per channel
  ReqDepth : 2;
  RspOutDepth : 1;
  WriteBackDataDepth : 1;
  SnoopDataDepth : 1;

  -- buffers each L1 credits to the home node
  FillDepth : 1;
  AckDepth : 1;
  SnoopDepth : 1;

  MissEntries : 1;
  WriteBackEntries : 1;

type
  Cache : scalarset(CacheCount);
  Line : scalarset(LineCount);

  -- true while the copy holds the last write to its line
  Value : boolean;

  Mesi : enum { Invalid, Shared, Exclusive, Modified };
  ReqOp : enum { RdShared, RdUnique, WrBack, WrClean };
  SnpOp : enum { SnpShared, SnpInval };
  RspOp : enum { RspSnoop, RspCompAck };
  DirState : enum { DirNone, DirSharer, DirOwner };
  SnoopStep : enum { StepNone, StepWait, StepDone };

  Miss : record
    valid : boolean;
    op : ReqOp;
    sent : boolean;
  end;

  WriteBack : record
    valid : boolean;
    op : ReqOp;
    data : Value;
  end;

  CacheLine : record
    state : Mesi;
    data : Value;
    miss : Miss;
    writeBack : WriteBack;
  end;

  -- channel slots, at most one message per L1, line and channel
  ReqMsg : record
    valid : boolean;
    op : ReqOp;
  end;

  RspMsg : record
    valid : boolean;
    op : RspOp;
    state : Mesi;
    data : boolean;
  end;

  Beat : record
    valid : boolean;
    data : Value;
  end;

  FillMsg : record
    valid : boolean;
    state : Mesi;
    faulty : boolean;
    data : Value;
  end;

  SnpMsg : record
    valid : boolean;
    op : SnpOp;
  end;

  Port : record
    read : ReqMsg;
    writeBack : ReqMsg;
    rsp : RspMsg;
    writeBackData : Beat;
    snoopData : Beat;
    fill : FillMsg;
    ack : boolean;
    snp : SnpMsg;
  end;

  Transaction : record
    requester : Cache;
    op : ReqOp;
    granted : boolean;
    step : array [Cache] of SnoopStep;
    dataDue : array [Cache] of boolean;
    dataSeen : array [Cache] of boolean;
  end;

  HomeLine : record
    memory : Value;
    dir : array [Cache] of DirState;
    busy : boolean;
    txn : Transaction;
  end;

var
  l1 : array [Cache] of array [Line] of CacheLine;
  port : array [Cache] of array [Line] of Port;
  home : array [Line] of HomeLine;

-- resources in use per L1

function missUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if l1[c][l].miss.valid then n := n + 1; end;
  end;
  return n;
end;

function writeBackUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if l1[c][l].writeBack.valid then n := n + 1; end;
  end;
  return n;
end;

function reqUsed(c : Cache) : 0 .. 2 * LineCount;
var n : 0 .. 2 * LineCount;
begin
  n := 0;
  for l : Line do
    if port[c][l].read.valid then n := n + 1; end;
    if port[c][l].writeBack.valid then n := n + 1; end;
  end;
  return n;
end;

function rspUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if port[c][l].rsp.valid then n := n + 1; end;
  end;
  return n;
end;

function writeBackDataUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if port[c][l].writeBackData.valid then n := n + 1; end;
  end;
  return n;
end;

function snoopDataUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if port[c][l].snoopData.valid then n := n + 1; end;
  end;
  return n;
end;

function fillUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if port[c][l].fill.valid then n := n + 1; end;
  end;
  return n;
end;

function ackUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if port[c][l].ack then n := n + 1; end;
  end;
  return n;
end;

function snpUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if port[c][l].snp.valid then n := n + 1; end;
  end;
  return n;
end;

function reqFree(c : Cache) : boolean;
begin
  return reqUsed(c) < ReqDepth;
end;

function rspFree(c : Cache) : boolean;
begin
  return rspUsed(c) < RspOutDepth;
end;

-- L1 actions

-- every other copy of the line, in caches, buffers, channels and L2, becomes stale
procedure write(c : Cache; l : Line);
begin
  for o : Cache do
    if l1[o][l].state != Invalid then l1[o][l].data := false; end;
    if l1[o][l].writeBack.valid then l1[o][l].writeBack.data := false; end;
    if port[o][l].writeBackData.valid then port[o][l].writeBackData.data := false; end;
    if port[o][l].snoopData.valid then port[o][l].snoopData.data := false; end;
    if port[o][l].fill.valid & !port[o][l].fill.faulty then port[o][l].fill.data := false; end;
  end;
  home[l].memory := false;
  l1[c][l].data := true;
end;

procedure invalidate(c : Cache; l : Line);
begin
  l1[c][l].state := Invalid;
  undefine l1[c][l].data;
end;

-- credits are guards, while a second message in one slot is an error
procedure sendRsp(c : Cache; l : Line; op : RspOp; state : Mesi; data : boolean);
begin
  assert !port[c][l].rsp.valid "two RSP messages for one line";
  port[c][l].rsp.valid := true;
  port[c][l].rsp.op := op;
  if op = RspSnoop then
    port[c][l].rsp.state := state;
    port[c][l].rsp.data := data;
  end;
end;

-- a miss is held while its line has an unacknowledged write-back
procedure allocateMiss(c : Cache; l : Line; op : ReqOp);
begin
  l1[c][l].miss.valid := true;
  l1[c][l].miss.op := op;
  l1[c][l].miss.sent := !l1[c][l].writeBack.valid;
  if l1[c][l].miss.sent then
    assert !port[c][l].read.valid "two reads for one line";
    port[c][l].read.valid := true;
    port[c][l].read.op := op;
  end;
end;

function missAllowed(c : Cache; l : Line) : boolean;
begin
  return !l1[c][l].miss.valid & missUsed(c) < MissEntries
         & (l1[c][l].writeBack.valid | reqFree(c));
end;

-- the WR_* request and its data beat leave together
procedure allocateWriteBack(c : Cache; l : Line; op : ReqOp);
begin
  l1[c][l].writeBack.valid := true;
  l1[c][l].writeBack.op := op;
  l1[c][l].writeBack.data := l1[c][l].data;
  assert !port[c][l].writeBack.valid & !port[c][l].writeBackData.valid "two write-backs for one line";
  port[c][l].writeBack.valid := true;
  port[c][l].writeBack.op := op;
  port[c][l].writeBackData.valid := true;
  port[c][l].writeBackData.data := l1[c][l].data;
end;

function writeBackAllowed(c : Cache; l : Line) : boolean;
begin
  return !l1[c][l].writeBack.valid & writeBackUsed(c) < WriteBackEntries
         & reqFree(c) & writeBackDataUsed(c) < WriteBackDataDepth;
end;

-- home node actions

function needsSnoop(c : Cache; o : Cache; l : Line; op : ReqOp) : boolean;
begin
  return o != c & home[l].dir[o] != DirNone & (op = RdUnique | home[l].dir[o] = DirOwner);
end;

function snoopsDone(l : Line) : boolean;
begin
  return forall o : Cache do
           (home[l].txn.step[o] = StepNone | home[l].txn.step[o] = StepDone)
           & home[l].txn.dataDue[o] = home[l].txn.dataSeen[o]
         end;
end;

startstate "reset"
begin
  undefine l1;
  undefine port;
  undefine home;
  for c : Cache do
    for l : Line do
      l1[c][l].state := Invalid;
      l1[c][l].miss.valid := false;
      l1[c][l].writeBack.valid := false;
      port[c][l].read.valid := false;
      port[c][l].writeBack.valid := false;
      port[c][l].rsp.valid := false;
      port[c][l].writeBackData.valid := false;
      port[c][l].snoopData.valid := false;
      port[c][l].fill.valid := false;
      port[c][l].ack := false;
      port[c][l].snp.valid := false;
    end;
  end;
  for l : Line do
    home[l].memory := true;
    home[l].busy := false;
    for c : Cache do
      home[l].dir[c] := DirNone;
    end;
  end;
end;

ruleset c : Cache; l : Line do

  -- core side

  rule "load miss"
    l1[c][l].state = Invalid & missAllowed(c, l)
  ==>
  begin
    allocateMiss(c, l, RdShared);
  end;

  rule "store miss or upgrade"
    (l1[c][l].state = Invalid | l1[c][l].state = Shared) & missAllowed(c, l)
  ==>
  begin
    allocateMiss(c, l, RdUnique);
  end;

  -- a store waits for the WB_ACK of a clean copy, so the ack finds the line unchanged
  rule "store hit"
    (l1[c][l].state = Exclusive | l1[c][l].state = Modified) & !l1[c][l].writeBack.valid
  ==>
  begin
    l1[c][l].state := Modified;
    write(c, l);
  end;

  -- victims and clean copies

  rule "silent eviction"
    (l1[c][l].state = Shared | l1[c][l].state = Exclusive)
    & !l1[c][l].miss.valid & !l1[c][l].writeBack.valid
  ==>
  begin
    invalidate(c, l);
  end;

  rule "dirty eviction"
    l1[c][l].state = Modified & writeBackAllowed(c, l)
  ==>
  begin
    allocateWriteBack(c, l, WrBack);
    invalidate(c, l);
  end;

  rule "clean copy"
    l1[c][l].state = Modified & writeBackAllowed(c, l)
  ==>
  begin
    allocateWriteBack(c, l, WrClean);
  end;

  rule "send held read"
    l1[c][l].miss.valid & !l1[c][l].miss.sent & !l1[c][l].writeBack.valid
    & reqFree(c)
  ==>
  begin
    cover true "read held behind a write-back";
    l1[c][l].miss.sent := true;
    port[c][l].read.valid := true;
    port[c][l].read.op := l1[c][l].miss.op;
  end;

  -- L1 receives

  -- COMP_ACK leaves with the install, so a fill waits for an RSP credit
  rule "fill"
    port[c][l].fill.valid & rspFree(c)
  ==>
  begin
    alias line : l1[c][l]; fill : port[c][l].fill do
      if !(line.miss.valid & line.miss.sent) then
        error "fill without an outstanding read";
      end;
      if !(line.state = Invalid | (line.state = Shared & line.miss.op = RdUnique)) then
        error "fill for a line already held";
      end;
      cover line.state = Shared & !fill.faulty "upgrade fill";
      cover line.state = Shared & fill.faulty "errored upgrade fill";
      cover line.state = Invalid & fill.faulty "errored fill";
      -- an errored upgrade drops the shared copy, because the home node no longer lists it
      if fill.faulty then
        if line.state = Shared then
          invalidate(c, l);
        end;
      else
        if line.miss.op = RdUnique & fill.state != Exclusive then
          error "RD_UNIQUE granted without ownership";
        end;
        assert fill.data "fill returns stale data";
        line.state := fill.state;
        line.data := fill.data;
      end;
      undefine line.miss;
      line.miss.valid := false;
      undefine fill;
      fill.valid := false;
    end;
    sendRsp(c, l, RspCompAck, Invalid, false);
  end;

  rule "write-back ack"
    port[c][l].ack
  ==>
  begin
    alias line : l1[c][l] do
      if !line.writeBack.valid then
        error "WB_ACK without a write-back";
      end;
      cover line.writeBack.op = WrClean & line.state = Modified "clean copy acknowledged";
      cover line.writeBack.op = WrClean & line.state = Shared "clean copy acknowledged after a downgrade";
      cover line.writeBack.op = WrClean & line.state = Invalid "clean copy acknowledged after an invalidation";
      if line.writeBack.op = WrClean & line.state = Modified then
        assert home[l].memory = line.data "L2 differs from the line at the WR_CLEAN ack";
        line.state := Exclusive;
      end;
      undefine line.writeBack;
      line.writeBack.valid := false;
    end;
    port[c][l].ack := false;
  end;

  -- the data beat follows SNP_RSP, and the home node may take the two in either order
  rule "snoop"
    port[c][l].snp.valid & rspFree(c) & snoopDataUsed(c) < SnoopDataDepth
  ==>
  var final : Mesi;
      withData : boolean;
  begin
    alias line : l1[c][l]; op : port[c][l].snp.op do
      cover line.state = Invalid & line.writeBack.valid & line.writeBack.op = WrBack
        "snoop answered from a write-back entry";
      cover line.state = Modified & line.writeBack.valid "snoop on a line with a clean copy";
      cover line.state = Shared & line.miss.valid & op = SnpInval "snoop during an upgrade";
      withData := line.state = Modified | (line.state = Invalid & line.writeBack.valid);
      if withData then
        assert !port[c][l].snoopData.valid "two snoop data beats for one line";
        port[c][l].snoopData.valid := true;
        if line.state = Modified then
          port[c][l].snoopData.data := line.data;
        else
          port[c][l].snoopData.data := line.writeBack.data;
        end;
      end;
      if op = SnpShared & line.state != Invalid then
        final := Shared;
        line.state := Shared;
      else
        final := Invalid;
        invalidate(c, l);
      end;
    end;
    undefine port[c][l].snp;
    port[c][l].snp.valid := false;
    sendRsp(c, l, RspSnoop, final, withData);
  end;

  -- home node receives

  -- one read transaction per line, snoops leave with the start
  rule "home read start"
    !home[l].busy & port[c][l].read.valid
    & forall o : Cache do
        needsSnoop(c, o, l, port[c][l].read.op)
        -> snpUsed(o) < SnoopDepth
      end
  ==>
  begin
    alias h : home[l]; op : port[c][l].read.op do
      h.busy := true;
      h.txn.requester := c;
      h.txn.op := op;
      h.txn.granted := false;
      for o : Cache do
        h.txn.dataDue[o] := false;
        h.txn.dataSeen[o] := false;
        if needsSnoop(c, o, l, op) then
          assert !port[o][l].snp.valid "two snoops for one line";
          port[o][l].snp.valid := true;
          if op = RdUnique then
            port[o][l].snp.op := SnpInval;
          else
            port[o][l].snp.op := SnpShared;
          end;
          h.txn.step[o] := StepWait;
        else
          h.txn.step[o] := StepNone;
        end;
      end;
      cover h.dir[c] = DirOwner "read from an owner that dropped its copy";
      -- a requester still listed dropped its copy silently or is upgrading
      h.dir[c] := DirNone;
    end;
    undefine port[c][l].read;
    port[c][l].read.valid := false;
  end;

  rule "home snoop response"
    port[c][l].rsp.valid & port[c][l].rsp.op = RspSnoop
  ==>
  begin
    alias h : home[l]; rsp : port[c][l].rsp do
      if !(h.busy & h.txn.step[c] = StepWait) then
        error "unexpected SNP_RSP";
      end;
      if h.txn.op = RdUnique & rsp.state != Invalid then
        error "SNP_INVAL answered with a copy kept";
      end;
      if !rsp.data & h.txn.dataSeen[c] then
        error "snoop data without the data flag";
      end;
      h.txn.step[c] := StepDone;
      h.txn.dataDue[c] := rsp.data;
      if rsp.state = Shared then
        h.dir[c] := DirSharer;
      else
        h.dir[c] := DirNone;
      end;
    end;
    undefine port[c][l].rsp;
    port[c][l].rsp.valid := false;
  end;

  rule "home snoop data"
    port[c][l].snoopData.valid
  ==>
  begin
    alias h : home[l] do
      if !h.busy then
        error "snoop data with no transaction";
      end;
      if !(h.txn.step[c] = StepWait | (h.txn.step[c] = StepDone & h.txn.dataDue[c]))
         | h.txn.dataSeen[c] then
        error "unexpected snoop data";
      end;
      cover h.txn.step[c] = StepWait "snoop data ahead of SNP_RSP";
      h.memory := port[c][l].snoopData.data;
      h.txn.dataSeen[c] := true;
    end;
    undefine port[c][l].snoopData;
    port[c][l].snoopData.valid := false;
  end;

  rule "home comp ack"
    port[c][l].rsp.valid & port[c][l].rsp.op = RspCompAck
  ==>
  begin
    alias h : home[l] do
      if !(h.busy & h.txn.granted & h.txn.requester = c) then
        error "unexpected COMP_ACK";
      end;
      h.busy := false;
      undefine h.txn;
    end;
    undefine port[c][l].rsp;
    port[c][l].rsp.valid := false;
  end;

  -- written only while the writer is still the owner, acknowledged always
  rule "home write-back"
    port[c][l].writeBack.valid & port[c][l].writeBackData.valid & ackUsed(c) < AckDepth
  ==>
  begin
    alias h : home[l] do
      cover h.dir[c] != DirOwner "late write-back dropped";
      cover h.busy & h.txn.requester = c & h.txn.granted "write-back ahead of COMP_ACK";
      if h.dir[c] = DirOwner then
        h.memory := port[c][l].writeBackData.data;
        if port[c][l].writeBack.op = WrBack then
          h.dir[c] := DirNone;
        end;
      end;
    end;
    undefine port[c][l].writeBack;
    port[c][l].writeBack.valid := false;
    undefine port[c][l].writeBackData;
    port[c][l].writeBackData.valid := false;
    assert !port[c][l].ack "two WB_ACKs for one line";
    port[c][l].ack := true;
  end;

  -- home node grants, the directory changes when the fill is sent
  ruleset fillError : boolean do
    rule "home grant"
      home[l].busy & home[l].txn.requester = c & !home[l].txn.granted
      & snoopsDone(l)
      & fillUsed(c) < FillDepth
    ==>
    var granted : Mesi;
    begin
      alias h : home[l]; fill : port[c][l].fill do
        if h.txn.op = RdUnique
           | !(exists o : Cache do o != c & h.dir[o] != DirNone end) then
          granted := Exclusive;
        else
          granted := Shared;
        end;
        assert !fill.valid "two fills for one line";
        fill.valid := true;
        fill.faulty := fillError;
        if fillError then
          h.dir[c] := DirNone;
        else
          fill.state := granted;
          fill.data := h.memory;
          if granted = Exclusive then
            h.dir[c] := DirOwner;
          else
            h.dir[c] := DirSharer;
          end;
        end;
        h.txn.granted := true;
      end;
    end;
  end;

end;

-- properties

invariant "single owner"
  forall l : Line do
    forall c : Cache do
      (l1[c][l].state = Exclusive | l1[c][l].state = Modified)
      -> forall o : Cache do o != c -> l1[o][l].state = Invalid end
    end
  end;

invariant "every copy holds the last write"
  forall c : Cache do
    forall l : Line do
      l1[c][l].state != Invalid -> l1[c][l].data
    end
  end;

invariant "L2 holds the last write when no dirty copy exists"
  forall l : Line do
    (forall c : Cache do
       l1[c][l].state != Modified & !l1[c][l].writeBack.valid & !port[c][l].snoopData.valid
     end)
    -> home[l].memory
  end;

invariant "the directory lists every owner"
  forall c : Cache do
    forall l : Line do
      (l1[c][l].state = Exclusive | l1[c][l].state = Modified) -> home[l].dir[c] = DirOwner
    end
  end;

invariant "the directory lists every copy"
  forall c : Cache do
    forall l : Line do
      l1[c][l].state = Shared
      -> (home[l].dir[c] != DirNone | (home[l].busy & home[l].txn.requester = c))
    end
  end;

cover "read ahead of the COMP_ACK for the same line"
  exists c : Cache do
    exists l : Line do
      port[c][l].read.valid & port[c][l].rsp.valid & port[c][l].rsp.op = RspCompAck
    end
  end;

liveness "every request completes"
  forall l : Line do
    !home[l].busy
    & forall c : Cache do
        !l1[c][l].miss.valid & !l1[c][l].writeBack.valid & !port[c][l].snoopData.valid
      end
  end;
