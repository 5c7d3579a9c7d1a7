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
  -- true while the copy holds the last write to its line
  Value : boolean;
