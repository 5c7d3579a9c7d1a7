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

-- reset of the fields that both models share

procedure resetFabric();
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
      port[c][l].fill.valid := false;
      port[c][l].ack := false;
      port[c][l].snp.valid := false;
    end;
  end;
  for l : Line do
    home[l].busy := false;
    for c : Cache do
      home[l].dir[c] := DirNone;
    end;
  end;
end;

-- L1 actions

procedure invalidate(c : Cache; l : Line);
begin
  l1[c][l].state := Invalid;
  undefine l1[c][l].data;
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

procedure checkFill(c : Cache; l : Line);
begin
  alias line : l1[c][l] do
    if !(line.miss.valid & line.miss.sent) then
      error "fill without an outstanding read";
    end;
    if !(line.state = Invalid | (line.state = Shared & line.miss.op = RdUnique)) then
      error "fill for a line already held";
    end;
  end;
end;

procedure clearFill(c : Cache; l : Line);
begin
  undefine l1[c][l].miss;
  l1[c][l].miss.valid := false;
  undefine port[c][l].fill;
  port[c][l].fill.valid := false;
end;

procedure checkWriteBackAck(c : Cache; l : Line);
begin
  if !l1[c][l].writeBack.valid then
    error "WB_ACK without a write-back";
  end;
end;

procedure takeWriteBackAck(c : Cache; l : Line);
begin
  alias line : l1[c][l] do
    if line.writeBack.op = WrClean & line.state = Modified then
      assert home[l].memory = line.data "L2 differs from the line at the WR_CLEAN ack";
      line.state := Exclusive;
    end;
    undefine line.writeBack;
    line.writeBack.valid := false;
  end;
  port[c][l].ack := false;
end;

-- home node actions

function needsSnoop(c : Cache; o : Cache; l : Line; op : ReqOp) : boolean;
begin
  return o != c & home[l].dir[o] != DirNone & (op = RdUnique | home[l].dir[o] = DirOwner);
end;

-- one read transaction per line, snoops leave with the start
function readStartable(c : Cache; l : Line) : boolean;
begin
  return !home[l].busy & port[c][l].read.valid
         & forall o : Cache do
             needsSnoop(c, o, l, port[c][l].read.op)
             -> snpUsed(o) < SnoopDepth
           end;
end;

procedure startRead(c : Cache; l : Line);
begin
  alias h : home[l]; op : port[c][l].read.op do
    h.busy := true;
    h.txn.requester := c;
    h.txn.op := op;
    h.txn.granted := false;
    for o : Cache do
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
    -- a requester still listed dropped its copy silently or is upgrading
    h.dir[c] := DirNone;
  end;
  undefine port[c][l].read;
  port[c][l].read.valid := false;
end;

procedure checkSnoopResponse(c : Cache; l : Line);
begin
  alias h : home[l]; rsp : port[c][l].rsp do
    if !(h.busy & h.txn.step[c] = StepWait) then
      error "unexpected SNP_RSP";
    end;
    if h.txn.op = RdUnique & rsp.state != Invalid then
      error "SNP_INVAL answered with a copy kept";
    end;
  end;
end;

procedure takeSnoopResponse(c : Cache; l : Line);
begin
  alias h : home[l]; rsp : port[c][l].rsp do
    h.txn.step[c] := StepDone;
    if rsp.state = Shared then
      h.dir[c] := DirSharer;
    else
      h.dir[c] := DirNone;
    end;
  end;
  undefine port[c][l].rsp;
  port[c][l].rsp.valid := false;
end;

function writeBackArrived(c : Cache; l : Line) : boolean;
begin
  return port[c][l].writeBack.valid & port[c][l].writeBackData.valid & ackUsed(c) < AckDepth;
end;

-- written only while the writer is still the owner, acknowledged always
procedure takeWriteBack(c : Cache; l : Line);
begin
  alias h : home[l] do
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

function grantDue(c : Cache; l : Line) : boolean;
begin
  return home[l].busy & home[l].txn.requester = c & !home[l].txn.granted
         & fillUsed(c) < FillDepth;
end;

-- the directory changes when the fill is sent
procedure grant(c : Cache; l : Line; fillError : boolean);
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

procedure endTransaction(c : Cache; l : Line);
begin
  if !(home[l].busy & home[l].txn.granted & home[l].txn.requester = c) then
    error "unexpected COMP_ACK";
  end;
  home[l].busy := false;
  undefine home[l].txn;
end;

ruleset c : Cache; l : Line do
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
end;

-- properties of both models

invariant "single owner"
  forall l : Line do
    forall c : Cache do
      (l1[c][l].state = Exclusive | l1[c][l].state = Modified)
      -> forall o : Cache do o != c -> l1[o][l].state = Invalid end
    end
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
