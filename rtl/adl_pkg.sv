package adl_pkg;

  // address geometry
  localparam int unsigned PaWidth = 44;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned SetWidth = 6;
  localparam int unsigned WayWidth = 3;
  localparam int unsigned RowSelWidth = 2;
  localparam int unsigned TagWidth = PaWidth - SetWidth - LineOffsetWidth;
  localparam int unsigned LineAddrWidth = PaWidth - LineOffsetWidth;
  localparam int unsigned DwAddrWidth = PaWidth - 3;
  localparam int unsigned DwSelWidth = LineOffsetWidth - 3;
  localparam int unsigned NumSets = 2 ** SetWidth;
  localparam int unsigned NumWays = 2 ** WayWidth;
  localparam int unsigned RowsPerLine = 2 ** RowSelWidth;

  // data widths
  localparam int unsigned DwBits = 64;
  localparam int unsigned DwBytes = DwBits / 8;
  localparam int unsigned RowBits = 128;
  localparam int unsigned RowBytes = RowBits / 8;
  localparam int unsigned LineBits = 512;
  localparam int unsigned LineBytes = LineBits / 8;

  // macro geometry
  localparam int unsigned DataMacroWords = NumSets * RowsPerLine;
  localparam int unsigned DataMacroAddrWidth = SetWidth + RowSelWidth;
  localparam int unsigned TagMacroWords = NumSets;
  localparam int unsigned TagMacroBits = NumWays * TagWidth;

  // identifiers
  localparam int unsigned LoadIdWidth = 6;
  localparam int unsigned TxnIdWidth = 4;
  localparam int unsigned SnoopIdWidth = 4;
  localparam int unsigned MshrIdWidth = 3;
  localparam int unsigned WriteBackIdWidth = 2;
  localparam int unsigned AbortCodeWidth = 8;
  localparam int unsigned DepthWidth = 3;
  localparam int unsigned LruBits = NumWays - 1;

  // apb
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  typedef struct packed {
    int unsigned PaWidth;
    int unsigned Sets;
    int unsigned Ways;
    int unsigned LineBytes;
    int unsigned MshrEntries;
    int unsigned LoadWaitEntries;
    int unsigned OverlayEntries;
    int unsigned StoreBufferEntries;
    int unsigned WriteBackEntries;
    int unsigned FillBufferEntries;
    int unsigned SnoopQueueEntries;
    int unsigned MaxNesting;
    bit          SigEnable;
    int unsigned SigBits;
    int unsigned SigHashes;
    int unsigned LoadIdWidth;
  } adl_cfg_t;

  localparam adl_cfg_t AdlBaseCfg = '{
      PaWidth: 44,
      Sets: 64,
      Ways: 8,
      LineBytes: 64,
      MshrEntries: 8,
      LoadWaitEntries: 32,
      OverlayEntries: 4,
      StoreBufferEntries: 8,
      WriteBackEntries: 4,
      FillBufferEntries: 2,
      SnoopQueueEntries: 4,
      MaxNesting: 7,
      SigEnable: 1'b0,
      SigBits: 2048,
      SigHashes: 4,
      LoadIdWidth: 6
  };

  localparam adl_cfg_t AdlSigCfg = '{
      PaWidth: 44,
      Sets: 64,
      Ways: 8,
      LineBytes: 64,
      MshrEntries: 8,
      LoadWaitEntries: 32,
      OverlayEntries: 4,
      StoreBufferEntries: 8,
      WriteBackEntries: 4,
      FillBufferEntries: 2,
      SnoopQueueEntries: 4,
      MaxNesting: 7,
      SigEnable: 1'b1,
      SigBits: 2048,
      SigHashes: 4,
      LoadIdWidth: 6
  };

  // line state
  typedef enum logic [1:0] {
    MesiI = 2'b00,
    MesiS = 2'b01,
    MesiE = 2'b10,
    MesiM = 2'b11
  } adl_mesi_e;

  typedef struct packed {
    adl_mesi_e mesi;
    logic      r;
    logic      w;
  } adl_line_state_t;

  // core port
  typedef enum logic [1:0] {
    CtrlBegin  = 2'd0,
    CtrlCommit = 2'd1,
    CtrlAbort  = 2'd2,
    CtrlFence  = 2'd3
  } adl_ctrl_op_e;

  typedef enum logic [1:0] {
    StatusOk      = 2'd0,
    StatusAborted = 2'd1,
    StatusError   = 2'd2
  } adl_ctrl_status_e;

  typedef enum logic [2:0] {
    CauseNone          = 3'd0,
    CauseConflict      = 3'd1,
    CauseCapacity      = 3'd2,
    CauseExplicit      = 3'd3,
    CauseNesting       = 3'd4,
    CauseNontxConflict = 3'd5,
    CauseInterrupt     = 3'd6
  } adl_cause_e;

  localparam int unsigned NumCauses = 7;

  typedef struct packed {
    logic [LoadIdWidth-1:0] id;
    logic [DwAddrWidth-1:0] addr;
    logic [DwBytes-1:0]     be;
  } adl_load_req_t;

  typedef struct packed {
    logic [LoadIdWidth-1:0] id;
    logic [DwBits-1:0]      data;
    logic                   error;
  } adl_load_rsp_t;

  typedef struct packed {
    logic [DwAddrWidth-1:0] addr;
    logic [DwBits-1:0]      data;
    logic [DwBytes-1:0]     be;
  } adl_store_req_t;

  typedef struct packed {
    adl_ctrl_op_e              op;
    logic [AbortCodeWidth-1:0] code;
  } adl_ctrl_req_t;

  typedef struct packed {
    adl_ctrl_status_e          status;
    logic [DepthWidth-1:0]     depth;
    adl_cause_e                cause;
    logic [AbortCodeWidth-1:0] code;
  } adl_ctrl_rsp_t;

  typedef struct packed {adl_cause_e cause;} adl_abort_t;

  // fabric port
  typedef enum logic [1:0] {
    ReqRdShared = 2'd0,
    ReqRdUnique = 2'd1,
    ReqWrBack   = 2'd2,
    ReqWrClean  = 2'd3
  } adl_req_op_e;

  typedef enum logic {
    SnpShared = 1'b0,
    SnpInval  = 1'b1
  } adl_snp_op_e;

  typedef enum logic {
    RspSnoop   = 1'b0,
    RspCompAck = 1'b1
  } adl_rsp_op_e;

  typedef enum logic {
    DatWriteBack = 1'b0,
    DatSnoop     = 1'b1
  } adl_dat_op_e;

  typedef struct packed {
    adl_req_op_e              op;
    logic [TxnIdWidth-1:0]    id;
    logic [LineAddrWidth-1:0] addr;
  } adl_fab_req_t;

  typedef struct packed {
    logic [TxnIdWidth-1:0] id;
    adl_mesi_e             state;
    logic                  error;
    logic [LineBits-1:0]   data;
  } adl_fab_fill_t;

  typedef struct packed {logic [TxnIdWidth-1:0] id;} adl_fab_ack_t;

  typedef struct packed {
    adl_snp_op_e              op;
    logic [SnoopIdWidth-1:0]  id;
    logic                     req_tx;
    logic [LineAddrWidth-1:0] addr;
  } adl_fab_snp_t;

  typedef struct packed {
    adl_rsp_op_e           op;
    logic [TxnIdWidth-1:0] id;
    adl_mesi_e             state;
    logic                  data;
  } adl_fab_rsp_t;

  typedef struct packed {
    adl_dat_op_e           op;
    logic [TxnIdWidth-1:0] id;
    logic [LineBits-1:0]   data;
  } adl_fab_dat_t;

  // internal channels
  typedef struct packed {
    logic [LoadIdWidth-1:0]   id;
    logic [LineAddrWidth-1:0] line;
    logic [DwSelWidth-1:0]    dw;
    logic [DwBytes-1:0]       be;
    logic                     tx;
    logic [DwBytes-1:0]       overlay_mask;
    logic [DwBits-1:0]        overlay_data;
  } adl_load_miss_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic                     upgrade;
    logic [WayWidth-1:0]      way;
    logic                     tx;
  } adl_drain_miss_t;

  // address helpers
  function automatic logic [SetWidth-1:0] line_set(input logic [LineAddrWidth-1:0] line);
    return line[SetWidth-1:0];
  endfunction

  function automatic logic [TagWidth-1:0] line_tag(input logic [LineAddrWidth-1:0] line);
    return line[LineAddrWidth-1:SetWidth];
  endfunction

  function automatic logic [LineAddrWidth-1:0] dw_line(input logic [DwAddrWidth-1:0] addr);
    return addr[DwAddrWidth-1:DwSelWidth];
  endfunction

  function automatic logic [DataMacroAddrWidth-1:0] dw_row(input logic [DwAddrWidth-1:0] addr);
    return addr[DwSelWidth+SetWidth-1:1];
  endfunction

endpackage
