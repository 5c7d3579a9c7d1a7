type
  RspOp : enum { RspSnoop };
  TxState : enum { TxIdle, TxActive };

  -- ghost record of what the open transaction read
  ReadMark : enum { Unread, ReadCurrent, ReadOverwritten };

  Miss : record
    valid : boolean;
    op : ReqOp;
    sent : boolean;
    txLoad : boolean;
  end;

  CacheLine : record
    state : Mesi;
    data : Value;
    r : boolean;
    w : boolean;
    storeWaiting : boolean;
    miss : Miss;
    writeBack : WriteBack;
    read : ReadMark;
    wrote : boolean;
  end;

  -- a snoop data beat travels with its SNP_RSP
  RspMsg : record
    valid : boolean;
    op : RspOp;
    state : Mesi;
    data : boolean;
    value : Value;
  end;

  Port : record
    read : ReqMsg;
    writeBack : ReqMsg;
    rsp : RspMsg;
    writeBackData : Beat;
    fill : FillMsg;
    ack : boolean;
    snp : SnpMsg;
  end;

  Transaction : record
    requester : Cache;
    op : ReqOp;
    granted : boolean;
    step : array [Cache] of SnoopStep;
  end;

  HomeLine : record
    memory : Value;
    dir : array [Cache] of DirState;
    busy : boolean;
    txn : Transaction;
  end;

var
  l1 : array [Cache] of array [Line] of CacheLine;
  tx : array [Cache] of TxState;
  port : array [Cache] of array [Line] of Port;
  home : array [Line] of HomeLine;
