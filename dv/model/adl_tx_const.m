const
  CacheCount : 2;
  LineCount : 2;

  -- credits each L1 holds, per channel
  ReqDepth : 1;
  RspOutDepth : 1;
  WriteBackDataDepth : 1;

  -- buffers each L1 credits to the home node
  FillDepth : 1;
  AckDepth : 1;
  SnoopDepth : 1;

  MissEntries : 1;
  WriteBackEntries : 1;

  -- an errored upgrade fill that drops an S copy with R set aborts the transaction
  ErrorDropAborts : true;

  -- turned off only to break progress on purpose, so that the liveness check is seen to fail
  AckLateWriteBack : true;

  -- reductions for the run of make model
  SilentEviction : true;
  ConcurrentTransactions : true;
  CheckProgress : true;

type
  -- Fresh is the last committed write, Spec a store of the open transaction
  Value : enum { Stale, Fresh, Spec };
