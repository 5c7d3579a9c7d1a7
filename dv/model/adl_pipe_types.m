type
  -- Fresh is the last committed write, Spec a store of the open transaction
  Value : enum { Stale, Fresh, Spec };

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

  Miss : record
    valid : boolean;
    step : MissStep;
    op : ReqOp;
    grant : Grant;
    txLoad : boolean;
  end;
