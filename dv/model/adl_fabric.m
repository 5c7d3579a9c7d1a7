function snoopDataUsed(c : Cache) : 0 .. LineCount;
var n : 0 .. LineCount;
begin
  n := 0;
  for l : Line do
    if port[c][l].snoopData.valid then n := n + 1; end;
  end;
  return n;
end;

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

function snoopsDone(l : Line) : boolean;
begin
  return forall o : Cache do
           (home[l].txn.step[o] = StepNone | home[l].txn.step[o] = StepDone)
           & home[l].txn.dataDue[o] = home[l].txn.dataSeen[o]
         end;
end;

startstate "reset"
begin
  resetFabric();
  for l : Line do
    home[l].memory := true;
    for c : Cache do
      port[c][l].snoopData.valid := false;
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

  -- L1 receives

  -- COMP_ACK leaves with the install, so a fill waits for an RSP credit
  rule "fill"
    port[c][l].fill.valid & rspFree(c)
  ==>
  begin
    checkFill(c, l);
    alias line : l1[c][l]; fill : port[c][l].fill do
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
    end;
    clearFill(c, l);
    sendRsp(c, l, RspCompAck, Invalid, false);
  end;

  rule "write-back ack"
    port[c][l].ack
  ==>
  begin
    checkWriteBackAck(c, l);
    alias line : l1[c][l] do
      cover line.writeBack.op = WrClean & line.state = Modified "clean copy acknowledged";
      cover line.writeBack.op = WrClean & line.state = Shared "clean copy acknowledged after a downgrade";
      cover line.writeBack.op = WrClean & line.state = Invalid "clean copy acknowledged after an invalidation";
    end;
    takeWriteBackAck(c, l);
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

  rule "home read start"
    readStartable(c, l)
  ==>
  begin
    cover home[l].dir[c] = DirOwner "read from an owner that dropped its copy";
    for o : Cache do
      home[l].txn.dataDue[o] := false;
      home[l].txn.dataSeen[o] := false;
    end;
    startRead(c, l);
  end;

  rule "home snoop response"
    port[c][l].rsp.valid & port[c][l].rsp.op = RspSnoop
  ==>
  begin
    checkSnoopResponse(c, l);
    alias h : home[l]; rsp : port[c][l].rsp do
      if !rsp.data & h.txn.dataSeen[c] then
        error "snoop data without the data flag";
      end;
      h.txn.dataDue[c] := rsp.data;
    end;
    takeSnoopResponse(c, l);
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
    endTransaction(c, l);
    undefine port[c][l].rsp;
    port[c][l].rsp.valid := false;
  end;

  rule "home write-back"
    writeBackArrived(c, l)
  ==>
  begin
    alias h : home[l] do
      cover h.dir[c] != DirOwner "late write-back dropped";
      cover h.busy & h.txn.requester = c & h.txn.granted "write-back ahead of COMP_ACK";
    end;
    takeWriteBack(c, l);
  end;

  ruleset fillError : boolean do
    rule "home grant"
      grantDue(c, l) & snoopsDone(l)
    ==>
    begin
      grant(c, l, fillError);
    end;
  end;

end;

-- properties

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
