package tb_pkg;
  import adl_pkg::*;

  typedef logic [PaWidth-1:0] addr_t;
  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [DwAddrWidth-1:0] dw_t;
  typedef logic [LineBits-1:0] line_data_t;

  // agents on the fabric
  localparam int unsigned NumAgents = 4;
  localparam int unsigned AgentDut = 0;
  localparam int unsigned AgentHome = 3;
  localparam int unsigned NumPeers = 2;

  // directory states kept per agent
  localparam int unsigned HoldNone = 0;
  localparam int unsigned HoldShared = 1;
  localparam int unsigned HoldOwned = 2;

  // peer to home node
  typedef enum logic [1:0] {
    PeerRdShared = 2'd0,
    PeerRdUnique = 2'd1,
    PeerWrBack   = 2'd2
  } peer_op_e;

  typedef struct packed {
    peer_op_e   op;
    logic       tx;
    line_t      line;
    line_data_t data;
  } peer_req_t;

  typedef struct packed {
    line_t      line;
    adl_mesi_e  state;
    line_data_t data;
  } peer_grant_t;

  typedef struct packed {
    adl_snp_op_e op;
    line_t       line;
  } peer_snp_t;

  typedef struct packed {
    line_t      line;
    adl_mesi_e  state;
    logic       has_data;
    line_data_t data;
  } peer_rsp_t;

  // register offsets
  localparam logic [ApbAddrWidth-1:0] CsrStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] CsrControl = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] CsrFillError = 12'h010;
  localparam logic [ApbAddrWidth-1:0] CsrLastAbort = 12'h014;
  localparam logic [ApbAddrWidth-1:0] CsrLastAbortLine = 12'h018;
  localparam logic [ApbAddrWidth-1:0] CsrLastAbortLineHi = 12'h01c;
  localparam logic [ApbAddrWidth-1:0] CsrAbortsFirst = 12'h020;
  localparam logic [ApbAddrWidth-1:0] CsrCommits = 12'h038;
  localparam logic [ApbAddrWidth-1:0] CsrLoads = 12'h03c;
  localparam logic [ApbAddrWidth-1:0] CsrStores = 12'h040;
  localparam logic [ApbAddrWidth-1:0] CsrDataEnables = 12'h044;
  localparam logic [ApbAddrWidth-1:0] CsrTagEnables = 12'h048;
  localparam logic [ApbAddrWidth-1:0] CsrGatedCycles = 12'h04c;
  localparam logic [ApbAddrWidth-1:0] CsrCycles = 12'h05c;

  // transactions of the core as the testbench sees them at the port
  localparam int unsigned MaxDepth = 7;

  typedef enum int {
    CoreIdle,
    CoreActive,
    CoreAborted
  } core_tx_state_e;

  typedef enum int {
    TxRunning,
    TxCommitted,
    TxAborted,
    TxLostAtReset
  } tx_outcome_e;

  typedef struct {
    int unsigned     id;
    tx_outcome_e     outcome;
    adl_cause_e      cause;
    logic [7:0]      code;
    bit              reported;
    longint unsigned report_rise;
    longint unsigned begun;
    longint unsigned ended;
    int unsigned     loads;
    int unsigned     stores;
    int unsigned     max_depth;
  } tx_record_t;

  // simulation state shared by every model
  string test_name = "none";
  bit verdict_printed = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned progress = 0;

  // xorshift64star, seeded from +seed so runs repeat on any simulator
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic void rng_seed(longint unsigned seed);
    rng_state = (seed + 64'd1) * 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == 0) rng_state = 64'd1;
  endfunction

  function automatic longint unsigned rng64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + int'(rng64() % (64'(high) - 64'(low) + 64'd1));
  endfunction

  function automatic bit chance(int unsigned permille);
    return (rng64() % 64'd1000) < 64'(permille);
  endfunction

  function automatic void fail(string reason);
    if (!verdict_printed) begin
      verdict_printed = 1'b1;
      $display("TEST FAILED: %s: %s", test_name, reason);
    end
    $fatal(1, "stopped at cycle %0d", cycle);
  endfunction

  function automatic void info(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // address helpers
  function automatic dw_t dw_of(addr_t address);
    return address[PaWidth-1:3];
  endfunction

  function automatic addr_t dw_address(dw_t dw);
    return {dw, 3'b000};
  endfunction

  function automatic line_t line_of_dw(dw_t dw);
    return dw[DwAddrWidth-1:DwSelWidth];
  endfunction

  function automatic addr_t line_address(line_t line);
    return {line, 6'b00_0000};
  endfunction

  function automatic line_t line_of(addr_t address);
    return address[PaWidth-1:LineOffsetWidth];
  endfunction

endpackage
