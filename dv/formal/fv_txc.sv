module fv_txc
  import adl_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          ctrl_req_valid_i,
    input adl_ctrl_req_t ctrl_req_i,
    input logic          abort_ready_i,
    input logic          irq_i,
    input logic          sb_empty_i,
    input logic          pipe_busy_i,
    input logic          miss_busy_i,
    input logic          capacity_abort_i,
    input logic          conflict_valid_i,
    input adl_cause_e    conflict_cause_i,
    input logic          s1_conflict_i
);
  logic                               ctrl_req_ready_o;
  logic                               ctrl_rsp_valid_o;
  adl_ctrl_rsp_t                      ctrl_rsp_o;
  logic                               abort_valid_o;
  adl_abort_t                         abort_o;
  logic                               conflict_pending_i;
  logic                               drain_req_o;
  logic                               tx_active_o;
  logic                               tx_aborted_o;
  logic                               tx_commit_o;
  logic                               tx_gang_clear_o;
  logic                               tx_abort_o;
  logic                               victim_hold_o;
  logic                               gate_en_o;
  logic          [    DepthWidth-1:0] tx_depth_o;
  logic                               commit_event_o;
  logic                               abort_event_o;
  adl_cause_e                         abort_cause_o;
  logic          [AbortCodeWidth-1:0] abort_code_o;

  // the snoop unit reports a conflict held in S2 as pending too
  assign conflict_pending_i = s1_conflict_i || conflict_valid_i;

  adl_txc u_dut (.*);

  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  fv_assume u_reset_first (.cond_i(!first_q || !rst_ni));
  fv_assume u_conflict_cause (.cond_i(conflict_cause_i inside {CauseConflict, CauseNontxConflict}));

  // the core keeps a request until it is taken and has one op open
  logic          req_q;
  adl_ctrl_req_t req_held_q;
  logic          op_open_q;
  adl_ctrl_op_e  op_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_q     <= 1'b0;
      op_open_q <= 1'b0;
    end else begin
      req_q      <= ctrl_req_valid_i && !ctrl_req_ready_o;
      req_held_q <= ctrl_req_i;
      if (ctrl_req_valid_i && ctrl_req_ready_o) begin
        op_open_q <= 1'b1;
        op_q      <= ctrl_req_i.op;
      end else if (ctrl_rsp_valid_o) begin
        op_open_q <= 1'b0;
      end
    end
  end
  fv_assume u_req_held (.cond_i(!req_q || (ctrl_req_valid_i && ctrl_req_i == req_held_q)));
  fv_assume u_one_op (.cond_i(!ctrl_req_valid_i || !op_open_q || req_q));

  // a transaction is open from its begin to its one end
  logic tx_open_q;
  logic tx_end;
  logic aborted_was_q;
  logic conflict_q;
  logic commit_q;
  logic gang_q;
  logic report_q;
  adl_cause_e report_cause_q;

  assign tx_end = tx_gang_clear_o || (abort_valid_o && abort_ready_i) ||
                  (tx_abort_o && !abort_event_o) ||
                  (tx_abort_o && abort_cause_o inside {CauseExplicit, CauseNesting});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_open_q      <= 1'b0;
      aborted_was_q  <= 1'b0;
      conflict_q     <= 1'b0;
      commit_q       <= 1'b0;
      gang_q         <= 1'b0;
      report_q       <= 1'b0;
      report_cause_q <= CauseNone;
    end else begin
      if (ctrl_rsp_valid_o && ctrl_rsp_o.status == StatusOk && op_q == CtrlBegin &&
          ctrl_rsp_o.depth == DepthWidth'(1)) begin
        tx_open_q <= 1'b1;
      end else if (tx_end) begin
        tx_open_q <= 1'b0;
      end
      aborted_was_q  <= abort_valid_o || tx_abort_o;
      conflict_q     <= tx_active_o && conflict_valid_i;
      commit_q       <= tx_commit_o;
      gang_q         <= tx_gang_clear_o;
      report_q       <= abort_valid_o && !abort_ready_i;
      report_cause_q <= abort_o.cause;
    end
  end

  // invariants of the state
  fv_assert p_depth_zero (
      .rst_ni(rst_ni),
      .cond_i(tx_active_o || tx_depth_o == '0)
  );
  fv_assert p_depth (
      .rst_ni(rst_ni),
      .cond_i(!tx_active_o || (tx_depth_o != '0 && 32'(tx_depth_o) <= AdlBaseCfg.MaxNesting))
  );
  fv_assert p_open (
      .rst_ni(rst_ni),
      .cond_i(!(tx_active_o || tx_aborted_o || tx_gang_clear_o) ||
      tx_open_q || (ctrl_rsp_valid_o && op_q == CtrlBegin))
  );
  fv_assert p_ready (
      .rst_ni(rst_ni),
      .cond_i(!op_open_q || !ctrl_req_ready_o)
  );
  fv_assert p_rsp_open (
      .rst_ni(rst_ni),
      .cond_i(!ctrl_rsp_valid_o || op_open_q)
  );
  fv_assert p_op_valid (
      .rst_ni(rst_ni),
      .cond_i(u_dut.op_valid_q == (op_open_q && !ctrl_rsp_valid_o))
  );
  fv_assert p_op_same (
      .rst_ni(rst_ni),
      .cond_i(!u_dut.op_valid_q || u_dut.op_q == op_q)
  );

  // every end closes an open transaction
  fv_assert p_one_end (
      .rst_ni(rst_ni),
      .cond_i(!tx_end || tx_open_q)
  );

  // a conflict in ACTIVE is reported in the next cycle
  fv_assert p_conflict_report (
      .rst_ni(rst_ni),
      .cond_i(!conflict_q || abort_valid_o)
  );

  // the report is held until the core takes it
  fv_assert p_report_held (
      .rst_ni(rst_ni),
      .cond_i(!report_q || (abort_valid_o && abort_o.cause == report_cause_q))
  );

  // commit starts drained with nothing pending, runs two cycles and answers
  fv_assert p_commit_start (
      .rst_ni(rst_ni),
      .cond_i(!tx_commit_o || (sb_empty_i && !pipe_busy_i &&
      !miss_busy_i && !conflict_pending_i && !capacity_abort_i))
  );
  fv_assert p_commit_second (
      .rst_ni(rst_ni),
      .cond_i(!commit_q || (tx_gang_clear_o && victim_hold_o && !tx_abort_o))
  );
  fv_assert p_commit_answer (
      .rst_ni(rst_ni),
      .cond_i(!gang_q || (ctrl_rsp_valid_o &&
      ctrl_rsp_o.status == StatusOk && ctrl_rsp_o.depth == '0 && !tx_abort_o))
  );
  fv_assert p_no_abort_in_commit (
      .rst_ni(rst_ni),
      .cond_i(!victim_hold_o || !tx_abort_o)
  );

  // an op answered after an abort is never OK, except a fence
  fv_assert p_no_ok_after_abort (
      .rst_ni(rst_ni),
      .cond_i(!(ctrl_rsp_valid_o &&
      ctrl_rsp_o.status == StatusOk && op_q != CtrlFence && aborted_was_q))
  );

  fv_cover c_deep (
      .rst_ni(rst_ni),
      .cond_i(tx_depth_o == DepthWidth'(AdlBaseCfg.MaxNesting))
  );
  fv_cover c_commit (
      .rst_ni(rst_ni),
      .cond_i(gang_q)
  );
  fv_cover c_report (
      .rst_ni(rst_ni),
      .cond_i(report_q && abort_ready_i)
  );
  fv_cover c_nesting (
      .rst_ni(rst_ni),
      .cond_i(abort_event_o && abort_cause_o == CauseNesting)
  );
endmodule
