module adl_txc
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type ctrl_req_t = adl_ctrl_req_t,
    parameter type ctrl_rsp_t = adl_ctrl_rsp_t,
    parameter type abort_t = adl_abort_t
) (
    input logic clk_i,
    // the assertions read the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // core control
    input  logic      ctrl_req_valid_i,
    output logic      ctrl_req_ready_o,
    input  ctrl_req_t ctrl_req_i,
    output logic      ctrl_rsp_valid_o,
    output ctrl_rsp_t ctrl_rsp_o,
    output logic      abort_valid_o,
    input  logic      abort_ready_i,
    output abort_t    abort_o,
    input  logic      irq_i,

    // units
    input  logic       sb_empty_i,
    input  logic       pipe_busy_i,
    input  logic       miss_busy_i,
    input  logic       capacity_abort_i,
    input  logic       conflict_valid_i,
    input  adl_cause_e conflict_cause_i,
    input  logic       conflict_pending_i,
    output logic       drain_req_o,
    output logic       tx_active_o,
    output logic       tx_aborted_o,
    output logic       tx_commit_o,
    output logic       tx_gang_clear_o,
    output logic       tx_abort_o,
    output logic       victim_hold_o,
    output logic       gate_en_o,

    // register events
    output logic       [    DepthWidth-1:0] tx_depth_o,
    output logic                            commit_event_o,
    output logic                            abort_event_o,
    output adl_cause_e                      abort_cause_o,
    output logic       [AbortCodeWidth-1:0] abort_code_o
);

  typedef enum logic [1:0] {
    TxIdle,
    TxActive,
    TxCommit,
    TxAborted
  } tx_state_e;

  if (Cfg.MaxNesting < 1 || Cfg.MaxNesting >= 2 ** DepthWidth) begin : gen_depth_check
    $error(
        "MaxNesting must be 1 to %0d, the largest depth the depth field holds", 2 ** DepthWidth - 1
    );
  end

  localparam logic [DepthWidth-1:0] MaxDepth = DepthWidth'(Cfg.MaxNesting);

  // state
  tx_state_e                         state_q;
  tx_state_e                         state_d;
  logic                              in_tx_q;
  logic         [    DepthWidth-1:0] depth_q;
  logic         [    DepthWidth-1:0] depth_d;
  adl_cause_e                        cause_q;
  adl_cause_e                        cause_d;
  logic                              irq_q;

  // control ops: nested ones and ops with a known answer finish in the cycle of
  // their acceptance; the others wait in op_q and act from the next cycle, so a
  // store accepted with them is in the buffer and no unit sees the request port
  logic                              ctrl_accept;
  logic                              fast_op;
  logic                              op_valid_q;
  adl_ctrl_op_e                      op_q;
  logic         [AbortCodeWidth-1:0] op_code_q;
  logic                              op_done;
  ctrl_rsp_t                         rsp_d;

  assign ctrl_accept = ctrl_req_valid_i && ctrl_req_ready_o;

  always_comb begin
    fast_op = 1'b0;
    if (ctrl_accept) begin
      case (state_q)
        TxIdle: fast_op = ctrl_req_i.op inside {CtrlCommit, CtrlAbort};
        TxActive: begin
          fast_op = (ctrl_req_i.op == CtrlBegin && depth_q != MaxDepth) ||
                    (ctrl_req_i.op == CtrlCommit && depth_q != DepthWidth'(1));
        end
        TxAborted: fast_op = ctrl_req_i.op != CtrlFence;
        default: fast_op = 1'b0;
      endcase
    end
  end

  // asynchronous abort sources, live only in ACTIVE
  logic       async_abort;
  adl_cause_e async_cause;

  assign async_abort = state_q == TxActive && (conflict_valid_i || capacity_abort_i || irq_q);

  always_comb begin
    if (conflict_valid_i) begin
      async_cause = conflict_cause_i;
    end else if (capacity_abort_i) begin
      async_cause = CauseCapacity;
    end else begin
      async_cause = CauseInterrupt;
    end
  end

  // outermost commit: drained, and no conflict in S1 or S2
  logic drained;
  logic commit_wait;
  logic commit_go;

  assign drained = sb_empty_i && !pipe_busy_i && !miss_busy_i;
  assign commit_wait = op_valid_q && op_q == CtrlCommit && state_q == TxActive &&
                       depth_q == DepthWidth'(1);
  assign commit_go = commit_wait && drained && !conflict_pending_i && !async_abort;

  // op outcome
  logic       sync_abort;
  adl_cause_e sync_cause;

  always_comb begin
    state_d      = state_q;
    depth_d      = depth_q;
    cause_d      = cause_q;
    op_done      = 1'b0;
    sync_abort   = 1'b0;
    sync_cause   = CauseNone;
    rsp_d        = '0;
    rsp_d.status = StatusOk;
    rsp_d.cause  = CauseNone;

    if (async_abort) begin
      state_d = TxAborted;
      depth_d = '0;
      cause_d = async_cause;
    end

    if (op_valid_q) begin
      case (state_q)
        TxIdle: begin
          case (op_q)
            CtrlBegin: begin
              if (sb_empty_i) begin
                op_done = 1'b1;
                state_d = TxActive;
                depth_d = DepthWidth'(1);
              end
            end
            CtrlFence: op_done = sb_empty_i;
            default: begin
              op_done      = 1'b1;
              rsp_d.status = StatusError;
            end
          endcase
        end

        TxActive: begin
          if (async_abort && op_q != CtrlFence) begin
            op_done = 1'b1;
          end else begin
            case (op_q)
              CtrlBegin: begin
                op_done = 1'b1;
                if (depth_q == MaxDepth) begin
                  sync_abort = 1'b1;
                  sync_cause = CauseNesting;
                end else begin
                  depth_d = depth_q + DepthWidth'(1);
                end
              end
              CtrlCommit: begin
                if (depth_q != DepthWidth'(1)) begin
                  op_done = 1'b1;
                  depth_d = depth_q - DepthWidth'(1);
                end else if (commit_go) begin
                  state_d = TxCommit;
                  depth_d = '0;
                end
              end
              CtrlAbort: begin
                op_done    = 1'b1;
                sync_abort = 1'b1;
                sync_cause = CauseExplicit;
              end
              default: op_done = sb_empty_i;
            endcase
          end
        end

        TxCommit: begin
          op_done = 1'b1;
          state_d = TxIdle;
        end

        default: op_done = op_q != CtrlFence || sb_empty_i;
      endcase
    end

    if (sync_abort) begin
      state_d = TxIdle;
      depth_d = '0;
    end

    // an op finishing at once changes the depth at most
    if (fast_op) begin
      op_done = 1'b1;
      if (state_q == TxIdle) begin
        rsp_d.status = StatusError;
      end else if (state_q == TxActive && !async_abort) begin
        depth_d = ctrl_req_i.op == CtrlBegin ? depth_q + DepthWidth'(1) : depth_q - DepthWidth'(1);
      end
    end

    // answer
    rsp_d.depth = depth_d;
    if (sync_abort) begin
      rsp_d.status = StatusAborted;
      rsp_d.cause  = sync_cause;
      rsp_d.code   = sync_cause == CauseExplicit ? op_code_q : '0;
    end else if ((fast_op || op_q != CtrlFence) && state_d == TxAborted) begin
      rsp_d.status = StatusAborted;
      rsp_d.cause  = cause_d;
    end

    // the core has taken the abort report
    if (state_q == TxAborted && abort_ready_i) begin
      state_d = TxIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TxIdle;
      in_tx_q <= 1'b0;
      depth_q <= '0;
      cause_q <= CauseNone;
      irq_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      in_tx_q <= state_q != TxIdle;
      depth_q <= depth_d;
      cause_q <= cause_d;
      irq_q   <= irq_i;
    end
  end

  // control handshake: one op at a time, ready again the cycle after the answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_req_ready_o <= 1'b0;
      op_valid_q       <= 1'b0;
      op_q             <= CtrlFence;
      op_code_q        <= '0;
      ctrl_rsp_valid_o <= 1'b0;
      ctrl_rsp_o       <= '0;
    end else begin
      ctrl_req_ready_o <= !(ctrl_accept || op_valid_q);
      ctrl_rsp_valid_o <= op_done;
      if (ctrl_accept && !fast_op) begin
        op_valid_q <= 1'b1;
        op_q       <= ctrl_req_i.op;
        op_code_q  <= ctrl_req_i.code;
      end else if (op_done) begin
        op_valid_q <= 1'b0;
      end
      if (op_done) begin
        ctrl_rsp_o <= rsp_d;
      end
    end
  end

  // unit controls
  assign tx_active_o = state_q == TxActive;
  assign tx_aborted_o = state_q == TxAborted;
  assign tx_commit_o = commit_go;
  assign tx_gang_clear_o = state_q == TxCommit;
  assign tx_abort_o = async_abort || sync_abort;
  assign victim_hold_o = commit_go || state_q == TxCommit;
  assign drain_req_o     = op_valid_q && (op_q == CtrlFence ||
                                          (op_q == CtrlBegin && state_q == TxIdle) || commit_wait);

  // the gated clock runs one cycle past the transaction for the final clear
  assign gate_en_o = state_q != TxIdle || in_tx_q;

  // abort report
  always_comb begin
    abort_o       = '0;
    abort_o.cause = cause_q;
  end

  assign abort_valid_o  = state_q == TxAborted;

  // register events
  assign tx_depth_o     = depth_q;
  assign commit_event_o = tx_gang_clear_o;
  assign abort_event_o  = tx_abort_o;
  assign abort_cause_o  = async_abort ? async_cause : sync_cause;
  assign abort_code_o   = !async_abort && sync_cause == CauseExplicit ? op_code_q : '0;

  // assertions
  logic op_open_q;
  logic tx_open_q;
  logic tx_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_open_q <= 1'b0;
    end else if (ctrl_accept) begin
      op_open_q <= 1'b1;
    end else if (ctrl_rsp_valid_o) begin
      op_open_q <= 1'b0;
    end
  end

  // a transaction ends with its commit, a synchronous abort or the accepted abort report
  assign tx_end = tx_gang_clear_o || sync_abort || (abort_valid_o && abort_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_open_q <= 1'b0;
    end else if (state_q == TxIdle && state_d == TxActive) begin
      tx_open_q <= 1'b1;
    end else if (tx_end) begin
      tx_open_q <= 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_rsp_valid_o |-> op_open_q)
  else $error("control response without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_rsp_valid_o |=> !ctrl_rsp_valid_o)
  else $error("control response valid for more than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) op_open_q |-> !ctrl_req_ready_o)
  else $error("control op accepted while another is answered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_end |-> tx_open_q)
  else $error("transaction ended twice or without a begin");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == TxIdle |-> depth_q == '0 && !tx_open_q)
  else $error("idle with a depth or an open transaction");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == TxActive |-> depth_q != '0 && tx_open_q)
  else $error("active without a legal depth");

  // the depth field holds one more level than a smaller configuration allows
  if (Cfg.MaxNesting < 2 ** DepthWidth - 1) begin : gen_depth_range
    assert property (@(posedge clk_i) disable iff (!rst_ni) depth_q <= MaxDepth)
    else $error("depth beyond MaxNesting");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {TxCommit, TxAborted} |-> depth_q == '0)
  else $error("depth left after commit or abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_valid_o && !abort_ready_i |=> abort_valid_o && $stable(
      abort_o
  ))
  else $error("abort status withdrawn before the core took it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_valid_o |-> abort_o.cause inside {CauseConflict, CauseCapacity, CauseNontxConflict,
                                            CauseInterrupt})
  else $error("abort report with a synchronous or no cause");

  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_hold_o |-> !tx_abort_o)
  else $error("abort raised in a commit cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_commit_o |-> sb_empty_i && !pipe_busy_i && !miss_busy_i && !conflict_pending_i)
  else $error("commit started before the drain or with a conflict pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_commit_o |=> !tx_commit_o && tx_gang_clear_o && victim_hold_o ##1
      !tx_gang_clear_o && !victim_hold_o && ctrl_rsp_valid_o && ctrl_rsp_o.status == StatusOk &&
      ctrl_rsp_o.depth == '0)
  else $error("commit not finished in two cycles and answered in the next");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_rsp_valid_o && ctrl_rsp_o.status == StatusOk |-> $past(
      state_q != TxAborted || op_q == CtrlFence
  ))
  else $error("begin, commit or abort answered OK while an abort report is pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_rsp_valid_o && ctrl_rsp_o.status != StatusAborted |->
      ctrl_rsp_o.cause == CauseNone && ctrl_rsp_o.code == '0)
  else $error("cause or code without an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_req_o |-> op_valid_q)
  else $error("drain requested without an op");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == TxIdle && !in_tx_q |-> !gate_en_o && !tx_active_o && !tx_aborted_o &&
      !tx_commit_o && !tx_gang_clear_o && !tx_abort_o && !victim_hold_o)
  else $error("transaction output raised while idle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_o |-> gate_en_o)
  else $error("abort edge with the gated clock off");

  // commit or abort outside a transaction is a core protocol error, answered ERROR
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ctrl_accept && state_q == TxIdle && !op_valid_q &&
      ctrl_req_i.op inside {CtrlCommit, CtrlAbort}))
  else $warning("core protocol error: %s at depth 0", ctrl_req_i.op.name());

  c_commit_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_go);
  c_commit_held_by_conflict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_wait && drained && conflict_pending_i);
  c_nesting_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sync_abort && sync_cause == CauseNesting);
  c_explicit_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sync_abort && sync_cause == CauseExplicit);
  c_async_abort_with_op :
  cover property (@(posedge clk_i) disable iff (!rst_ni) async_abort && op_valid_q);
  c_abort_report_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_valid_o && !abort_ready_i);
  c_op_while_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) op_valid_q && state_q == TxAborted);

endmodule
