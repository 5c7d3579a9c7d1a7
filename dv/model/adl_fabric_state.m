type
  RspOp : enum { RspSnoop, RspCompAck };

  Miss : record
    valid : boolean;
    op : ReqOp;
    sent : boolean;
  end;

  CacheLine : record
    state : Mesi;
    data : Value;
    miss : Miss;
    writeBack : WriteBack;
  end;

  RspMsg : record
    valid : boolean;
    op : RspOp;
    state : Mesi;
    data : boolean;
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
