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

  if (Cfg.MaxNesting >= 2 ** DepthWidth) begin : gen_depth_check
    $error("maximum nesting depth does not fit the depth field");
  end

  // transaction state
  tx_state_e                   state_q;
  logic                        commit_second_q;
  logic                        in_tx_q;
  logic       [DepthWidth-1:0] depth_q;
  adl_cause_e                  abort_cause_q;

  // abort sources while active
  logic                        abort_now;
  adl_cause_e                  abort_now_cause;

  assign abort_now = state_q == TxActive && (conflict_valid_i || capacity_abort_i || irq_i);

  always_comb begin
    if (conflict_valid_i) begin
      abort_now_cause = conflict_cause_i;
    end else if (capacity_abort_i) begin
      abort_now_cause = CauseCapacity;
    end else if (irq_i) begin
      abort_now_cause = CauseInterrupt;
    end else begin
      abort_now_cause = CauseNone;
    end
  end

  // next state: BEGIN is answered ERROR, so no transaction is entered from idle
  tx_state_e                   state_d;
  logic       [DepthWidth-1:0] depth_d;
  adl_cause_e                  abort_cause_d;

  always_comb begin
    state_d       = state_q;
    depth_d       = depth_q;
    abort_cause_d = abort_now ? abort_now_cause : abort_cause_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= TxIdle;
      commit_second_q <= 1'b0;
      in_tx_q         <= 1'b0;
      depth_q         <= '0;
      abort_cause_q   <= CauseNone;
    end else begin
      state_q         <= state_d;
      commit_second_q <= state_q == TxCommit && !commit_second_q;
      in_tx_q         <= state_q != TxIdle;
      depth_q         <= depth_d;
      abort_cause_q   <= abort_cause_d;
    end
  end

  // state outputs
  assign tx_active_o     = state_q == TxActive;
  assign tx_aborted_o    = state_q == TxAborted;
  assign tx_commit_o     = state_q == TxCommit && !commit_second_q;
  assign tx_gang_clear_o = state_q == TxCommit && commit_second_q;
  assign tx_abort_o      = abort_now;
  assign victim_hold_o   = state_q == TxCommit;
  assign tx_depth_o      = depth_q;

  // the gated clock runs one cycle past the transaction for the final clear
  assign gate_en_o       = state_q != TxIdle || in_tx_q;

  // abort status, raised while the core has not taken an asynchronous abort
  always_comb begin
    abort_o       = '0;
    abort_o.cause = abort_cause_q;
  end

  assign abort_valid_o  = tx_aborted_o;

  // register events
  assign commit_event_o = tx_gang_clear_o;
  assign abort_event_o  = abort_now;
  assign abort_cause_o  = abort_now_cause;
  assign abort_code_o   = '0;

  // control ops, one at a time
  logic      ctrl_accept;
  logic      fence_q;
  logic      fence_armed_q;
  logic      fence_done;
  logic      rsp_valid_d;
  ctrl_rsp_t rsp_d;

  assign ctrl_accept = ctrl_req_valid_i && ctrl_req_ready_o;

  // a store accepted with the fence reaches the buffer one edge later, so the check waits a cycle
  assign fence_done  = fence_q && fence_armed_q && sb_empty_i;
  assign rsp_valid_d = (ctrl_accept && ctrl_req_i.op != CtrlFence) || fence_done;
  assign drain_req_o = fence_q;

  always_comb begin
    rsp_d        = '0;
    rsp_d.status = StatusOk;
    rsp_d.depth  = depth_q;
    rsp_d.cause  = CauseNone;
    if (!fence_done) begin
      rsp_d.status = StatusError;
      rsp_d.depth  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_req_ready_o <= 1'b0;
      ctrl_rsp_valid_o <= 1'b0;
      ctrl_rsp_o       <= '0;
      fence_q          <= 1'b0;
      fence_armed_q    <= 1'b0;
    end else begin
      ctrl_req_ready_o <= !(ctrl_accept || (fence_q && !fence_done) || rsp_valid_d);
      ctrl_rsp_valid_o <= rsp_valid_d;
      if (rsp_valid_d) begin
        ctrl_rsp_o <= rsp_d;
      end
      if (ctrl_accept && ctrl_req_i.op == CtrlFence) begin
        fence_q       <= 1'b1;
        fence_armed_q <= 1'b0;
      end else if (fence_done) begin
        fence_q <= 1'b0;
      end else if (fence_q) begin
        fence_armed_q <= 1'b1;
      end
    end
  end

  // commit conditions and the abort ack are used once transactions are entered
  logic unused_inputs;
  assign unused_inputs = ^{pipe_busy_i, miss_busy_i, conflict_pending_i, abort_ready_i, ctrl_req_i.code};

  // assertions
  logic op_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_open_q <= 1'b0;
    end else if (ctrl_accept) begin
      op_open_q <= 1'b1;
    end else if (ctrl_rsp_valid_o) begin
      op_open_q <= 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_rsp_valid_o |-> op_open_q)
  else $error("control response without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_rsp_valid_o |=> !ctrl_rsp_valid_o)
  else $error("control response valid for more than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) op_open_q |-> !ctrl_req_ready_o)
  else $error("control op accepted while another is answered");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_accept && ctrl_req_i.op != CtrlFence |=>
      ctrl_rsp_valid_o && ctrl_rsp_o.status == StatusError && ctrl_rsp_o.depth == '0 &&
      ctrl_rsp_o.cause == CauseNone)
  else $error("begin, commit or abort not answered ERROR");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_rsp_valid_o && ctrl_rsp_o.status == StatusOk |-> $past(
      sb_empty_i
  ))
  else $error("fence answered before the store buffer drained");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_valid_o && !abort_ready_i |=> abort_valid_o && $stable(
      abort_o
  ))
  else $error("abort status withdrawn before the core took it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == TxIdle && !in_tx_q |-> !gate_en_o && !tx_active_o && !tx_aborted_o &&
      !tx_commit_o && !tx_gang_clear_o && !tx_abort_o && !victim_hold_o)
  else $error("transaction output raised while idle");

  // commit or abort outside a transaction is a core protocol error, answered ERROR
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ctrl_accept && depth_q == '0 && ctrl_req_i.op inside {CtrlCommit, CtrlAbort}))
  else $warning("core protocol error: %s at depth 0", ctrl_req_i.op.name());

endmodule
