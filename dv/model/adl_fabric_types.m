type
  Cache : scalarset(CacheCount);
  Line : scalarset(LineCount);

  Mesi : enum { Invalid, Shared, Exclusive, Modified };
  ReqOp : enum { RdShared, RdUnique, WrBack, WrClean };
  SnpOp : enum { SnpShared, SnpInval };
  DirState : enum { DirNone, DirSharer, DirOwner };
  SnoopStep : enum { StepNone, StepWait, StepDone };

  WriteBack : record
    valid : boolean;
    op : ReqOp;
    data : Value;
  end;

  -- channel slots, at most one message per L1, line and channel
  ReqMsg : record
    valid : boolean;
    op : ReqOp;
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
