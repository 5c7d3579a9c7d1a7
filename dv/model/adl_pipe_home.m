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
      if victimEntry(l) then b.listed[l] := ListedNone; end;
    end;
    if b.lines[l].state = Modified & !victimEntry(l) then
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
