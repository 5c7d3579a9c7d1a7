-- a new value of the line becomes visible, so every other copy and every
-- earlier read of an open transaction elsewhere is out of date
procedure publish(c : Cache; l : Line);
begin
  for o : Cache do
    if l1[o][l].state != Invalid & l1[o][l].data = Fresh then l1[o][l].data := Stale; end;
    if l1[o][l].writeBack.valid then l1[o][l].writeBack.data := Stale; end;
    if port[o][l].writeBackData.valid then port[o][l].writeBackData.data := Stale; end;
    if port[o][l].rsp.valid & port[o][l].rsp.op = RspSnoop & port[o][l].rsp.data then
      port[o][l].rsp.value := Stale;
    end;
    if port[o][l].fill.valid & !port[o][l].fill.faulty then port[o][l].fill.data := Stale; end;
    if o != c & l1[o][l].read = ReadCurrent then l1[o][l].read := ReadOverwritten; end;
  end;
  home[l].memory := Stale;
  l1[c][l].data := Fresh;
end;

procedure markRead(c : Cache; l : Line);
begin
  assert l1[c][l].data = Fresh "transactional load returns an old value";
  l1[c][l].r := true;
  if l1[c][l].read = Unread then
    l1[c][l].read := ReadCurrent;
  end;
end;

procedure clearTransaction(c : Cache);
begin
  for l : Line do
    l1[c][l].r := false;
    l1[c][l].w := false;
    l1[c][l].storeWaiting := false;
    l1[c][l].read := Unread;
    l1[c][l].wrote := false;
    if l1[c][l].miss.valid then l1[c][l].miss.txLoad := false; end;
  end;
  tx[c] := TxIdle;
end;

-- one edge: W lines die, the store buffer empties, waiting loads lose their mark
procedure abort(c : Cache);
begin
  for l : Line do
    if l1[c][l].wrote then
      assert home[l].memory = Fresh "L2 lost the value from before the transaction";
    end;
    if l1[c][l].w then
      invalidate(c, l);
    end;
  end;
  clearTransaction(c);
end;

procedure sendSnoopRsp(c : Cache; l : Line; state : Mesi; data : boolean; value : Value);
begin
  sendRsp(c, l, RspSnoop, state, data);
  if data then
    assert value != Spec "snoop data carries a speculative value";
    port[c][l].rsp.value := value;
  end;
end;

procedure openMiss(c : Cache; l : Line; op : ReqOp; txLoad : boolean);
begin
  allocateMiss(c, l, op);
  l1[c][l].miss.txLoad := txLoad;
end;

-- the transactional store is written, the line turns M with W set
procedure storeSpeculative(c : Cache; l : Line);
begin
  assert l1[c][l].state = Exclusive | (l1[c][l].state = Modified & l1[c][l].w)
    "transactional store into a dirty line without a clean copy";
  l1[c][l].state := Modified;
  l1[c][l].data := Spec;
  l1[c][l].w := true;
  l1[c][l].wrote := true;
  l1[c][l].storeWaiting := false;
end;

function snoopsDone(l : Line) : boolean;
begin
  return forall o : Cache do
           home[l].txn.step[o] = StepNone | home[l].txn.step[o] = StepDone
         end;
end;

startstate "reset"
begin
  resetFabric();
  for l : Line do
    home[l].memory := Fresh;
  end;
  for c : Cache do
    clearTransaction(c);
  end;
end;

-- transaction control

ruleset c : Cache do

  -- the store buffer holds no transactional store here, so BEGIN does not wait
  rule "begin"
    tx[c] = TxIdle
    & (ConcurrentTransactions | forall o : Cache do tx[o] = TxIdle end)
  ==>
  begin
    tx[c] := TxActive;
  end;

  -- any abort cause other than a conflict: explicit, capacity, interrupt
  rule "abort"
    tx[c] = TxActive
  ==>
  begin
    abort(c);
  end;

  rule "commit"
    tx[c] = TxActive
    & forall l : Line do
        !l1[c][l].storeWaiting & !(l1[c][l].miss.valid & l1[c][l].miss.txLoad)
      end
  ==>
  begin
    cover LineCount < 2
      | (exists l : Line do l1[c][l].w end & exists l : Line do l1[c][l].r & !l1[c][l].w end)
      "commit of reads and writes";
    cover LineCount < 2 | forall l : Line do l1[c][l].w end "commit of two written lines";
    for l : Line do
      if l1[c][l].read = ReadOverwritten then
        error "committed transaction read a value overwritten before its commit";
      end;
      if l1[c][l].wrote & !l1[c][l].w then
        error "a written line was lost before the commit";
      end;
    end;
    for l : Line do
      if l1[c][l].w then
        publish(c, l);
      end;
    end;
    clearTransaction(c);
  end;

end;

ruleset c : Cache; l : Line do

  -- core side

  rule "load miss"
    l1[c][l].state = Invalid & missAllowed(c, l)
  ==>
  begin
    openMiss(c, l, RdShared, tx[c] = TxActive);
  end;

  rule "store miss or upgrade"
    tx[c] = TxIdle
    & (l1[c][l].state = Invalid | l1[c][l].state = Shared) & missAllowed(c, l)
  ==>
  begin
    openMiss(c, l, RdUnique, false);
  end;

  -- a store waits for the WB_ACK of a clean copy, so the ack finds the line unchanged
  rule "store hit"
    tx[c] = TxIdle
    & (l1[c][l].state = Exclusive | l1[c][l].state = Modified) & !l1[c][l].writeBack.valid
  ==>
  begin
    l1[c][l].state := Modified;
    publish(c, l);
  end;

  -- transactional loads

  rule "transactional load hit"
    tx[c] = TxActive & l1[c][l].state != Invalid & !l1[c][l].r & !l1[c][l].w
  ==>
  begin
    markRead(c, l);
  end;

  rule "transactional load joins a read"
    tx[c] = TxActive & l1[c][l].state = Invalid & l1[c][l].miss.valid & !l1[c][l].miss.txLoad
  ==>
  begin
    cover l1[c][l].miss.op = RdUnique "transactional load joins RD_UNIQUE";
    l1[c][l].miss.txLoad := true;
  end;

  -- transactional stores wait in the store buffer and drain from there

  -- a store that can be written at once never waits in the store buffer
  rule "transactional store"
    tx[c] = TxActive & !l1[c][l].storeWaiting & !l1[c][l].w
  ==>
  begin
    if l1[c][l].state = Exclusive & !l1[c][l].writeBack.valid then
      storeSpeculative(c, l);
    else
      l1[c][l].storeWaiting := true;
    end;
  end;

  rule "transactional drain"
    l1[c][l].storeWaiting & l1[c][l].state = Exclusive & !l1[c][l].writeBack.valid
  ==>
  begin
    storeSpeculative(c, l);
  end;

  rule "clean copy"
    l1[c][l].storeWaiting & l1[c][l].state = Modified & !l1[c][l].w
    & writeBackAllowed(c, l)
  ==>
  begin
    assert l1[c][l].data = Fresh "write-back of an old or speculative value";
    allocateWriteBack(c, l, WrClean);
  end;

  rule "transactional drain miss"
    l1[c][l].storeWaiting
    & (l1[c][l].state = Invalid | l1[c][l].state = Shared) & missAllowed(c, l)
  ==>
  begin
    cover l1[c][l].state = Shared & l1[c][l].r "upgrade of a read-set line";
    openMiss(c, l, RdUnique, false);
  end;

  -- victims: a read- or write-set line leaves only after a capacity abort, and
  -- dirty victims are left to the fabric model

  rule "silent eviction"
    SilentEviction
    & (l1[c][l].state = Shared | l1[c][l].state = Exclusive)
    & !l1[c][l].r & !l1[c][l].w
    & !l1[c][l].miss.valid & !l1[c][l].writeBack.valid
  ==>
  begin
    invalidate(c, l);
  end;

  -- L1 receives

  -- the home node takes the COMP_ACK with the install, and a store waiting on an
  -- E grant is written before it
  rule "fill"
    port[c][l].fill.valid
  ==>
  begin
    checkFill(c, l);
    alias line : l1[c][l]; fill : port[c][l].fill do
      if fill.faulty then
        cover line.state = Shared & line.r & !line.storeWaiting
          "errored upgrade drops a read-set line";
        if line.storeWaiting then
          cover true "errored fill drops a transactional store";
          abort(c);
        elsif line.state = Shared & line.r & ErrorDropAborts then
          abort(c);
        end;
        if line.state = Shared then
          invalidate(c, l);
          line.r := false;
        end;
      else
        if line.miss.op = RdUnique & fill.state != Exclusive then
          error "RD_UNIQUE granted without ownership";
        end;
        assert fill.data = Fresh "fill returns an old value";
        line.state := fill.state;
        line.data := fill.data;
        if line.miss.txLoad then
          markRead(c, l);
        end;
        if line.storeWaiting & line.state = Exclusive then
          storeSpeculative(c, l);
        end;
      end;
    end;
    clearFill(c, l);
    endTransaction(c, l);
  end;

  rule "write-back ack"
    port[c][l].ack
  ==>
  begin
    checkWriteBackAck(c, l);
    alias line : l1[c][l] do
      cover line.writeBack.op = WrClean & line.state = Modified & line.storeWaiting
        "clean copy acknowledged for a waiting store";
      cover line.writeBack.op = WrClean & line.state = Modified & !line.storeWaiting
        "clean copy acknowledged after its transaction ended";
      cover line.writeBack.op = WrClean & line.state = Invalid "clean copy acknowledged after an invalidation";
    end;
    takeWriteBackAck(c, l);
  end;

  -- requester wins: a conflicting snoop aborts the local transaction
  rule "snoop"
    port[c][l].snp.valid & rspFree(c)
  ==>
  var final : Mesi;
      withData : boolean;
      conflict : boolean;
      value : Value;
  begin
    alias line : l1[c][l]; op : port[c][l].snp.op do
      cover line.state = Modified & line.writeBack.valid "snoop on a line with a clean copy";
      cover line.w & op = SnpShared "SNP_SHARED on a written line";
      cover line.w & op = SnpInval "SNP_INVAL on a written line";
      cover line.r & !line.w & line.state = Modified & op = SnpInval "SNP_INVAL on a dirty read-set line";
      cover line.r & op = SnpShared & line.state != Invalid "SNP_SHARED on a read-set line";
      conflict := line.w | (line.r & op = SnpInval);
      cover !ConcurrentTransactions
        | (conflict & home[l].busy
           & (l1[home[l].txn.requester][l].storeWaiting
              | (l1[home[l].txn.requester][l].miss.valid & l1[home[l].txn.requester][l].miss.txLoad)))
        "conflict between two transactions";
      if line.w then
        withData := false;
      else
        withData := line.state = Modified | (line.state = Invalid & line.writeBack.valid);
      end;
      if withData then
        if line.state = Modified then
          value := line.data;
        else
          value := line.writeBack.data;
        end;
      else
        value := Stale;
      end;
      if conflict then
        abort(c);
      end;
      if op = SnpShared & line.state != Invalid & !conflict then
        final := Shared;
        line.state := Shared;
      else
        final := Invalid;
        if line.state != Invalid then
          invalidate(c, l);
        end;
        line.r := false;
      end;
    end;
    undefine port[c][l].snp;
    port[c][l].snp.valid := false;
    sendSnoopRsp(c, l, final, withData, value);
  end;

  -- home node receives

  rule "home read start"
    readStartable(c, l)
  ==>
  begin
    startRead(c, l);
  end;

  rule "home snoop response"
    port[c][l].rsp.valid & port[c][l].rsp.op = RspSnoop
  ==>
  begin
    checkSnoopResponse(c, l);
    if port[c][l].rsp.data then
      home[l].memory := port[c][l].rsp.value;
    end;
    takeSnoopResponse(c, l);
  end;

  rule "home write-back"
    writeBackArrived(c, l)
  ==>
  var late : boolean;
  begin
    late := home[l].dir[c] != DirOwner;
    cover late & port[c][l].writeBack.op = WrClean "late clean copy dropped";
    takeWriteBack(c, l);
    if late & !AckLateWriteBack then
      port[c][l].ack := false;
    end;
  end;

  ruleset fillError : boolean do
    rule "home grant"
      grantDue(c, l) & snoopsDone(l)
      & !(fillError & home[l].txn.op = RdShared)
    ==>
    begin
      grant(c, l, fillError);
    end;
  end;

end;

-- properties

invariant "every copy holds the last committed write or its own transaction's write"
  forall c : Cache do
    forall l : Line do
      l1[c][l].state != Invalid
      -> (l1[c][l].w -> l1[c][l].data = Spec) & (!l1[c][l].w -> l1[c][l].data = Fresh)
    end
  end;

invariant "L2 holds the last committed write when no dirty copy exists"
  forall l : Line do
    (forall c : Cache do
       (l1[c][l].state != Modified | l1[c][l].w)
       & !l1[c][l].writeBack.valid
       & !(port[c][l].rsp.valid & port[c][l].rsp.op = RspSnoop & port[c][l].rsp.data)
     end)
    -> home[l].memory = Fresh
  end;

invariant "L2 holds the value from before the transaction of every written line"
  forall c : Cache do
    forall l : Line do
      l1[c][l].w -> home[l].memory = Fresh
    end
  end;

invariant "no speculative value outside its line"
  forall l : Line do
    home[l].memory != Spec
    & forall c : Cache do
        (l1[c][l].writeBack.valid -> l1[c][l].writeBack.data != Spec)
        & (port[c][l].fill.valid & !port[c][l].fill.faulty -> port[c][l].fill.data != Spec)
      end
  end;

invariant "a written line keeps W until commit or abort"
  forall c : Cache do
    forall l : Line do
      l1[c][l].wrote = l1[c][l].w
      & (l1[c][l].w -> l1[c][l].state = Modified & !l1[c][l].writeBack.valid)
    end
  end;

invariant "read and write sets exist only in a transaction"
  forall c : Cache do
    tx[c] = TxIdle
    -> forall l : Line do
         !l1[c][l].r & !l1[c][l].w & !l1[c][l].storeWaiting & l1[c][l].read = Unread
         & (l1[c][l].miss.valid -> !l1[c][l].miss.txLoad)
       end
  end;

invariant "R marks a valid line"
  forall c : Cache do
    forall l : Line do
      l1[c][l].r -> l1[c][l].state != Invalid
    end
  end;

cover "plain store waits for a clean copy of an ended transaction"
  exists c : Cache do
    exists l : Line do
      tx[c] = TxIdle & l1[c][l].state = Modified & l1[c][l].writeBack.valid
      & l1[c][l].writeBack.op = WrClean
    end
  end;

liveness "every request completes"
  !CheckProgress
  | forall l : Line do
    !home[l].busy
    & forall c : Cache do
        !l1[c][l].miss.valid & !l1[c][l].writeBack.valid
      end
  end;
