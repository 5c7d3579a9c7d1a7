module tb_txc;
  import adl_pkg::*;

  localparam adl_cfg_t Cfg = AdlBaseCfg;
  localparam int MaxNesting = Cfg.MaxNesting;
  localparam int RandomCycles = 40000;
  localparam int WatchdogCycles = 200000;

  // targets: response two cycles after the drain, report one cycle after S2
  localparam int CommitTarget = 2;
  localparam int ConflictTarget = 1;

  // clock and reset
  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // counted at the falling edge, so a value read at a rising edge names that edge
  always @(negedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "TEST FAILED: tb_txc, watchdog at cycle %0d", cycle);
  end

  // dut ports
  logic                               ctrl_req_valid;
  logic                               ctrl_req_ready;
  adl_ctrl_req_t                      ctrl_req;
  logic                               ctrl_rsp_valid;
  adl_ctrl_rsp_t                      ctrl_rsp;
  logic                               abort_valid;
  logic                               abort_ready;
  adl_abort_t                         abort_report;
  logic                               irq;
  logic                               sb_empty;
  logic                               pipe_busy;
  logic                               miss_busy;
  logic                               capacity_abort;
  logic                               conflict_valid;
  adl_cause_e                         conflict_cause;
  logic                               conflict_pending;
  logic                               s1_conflict;
  logic                               drain_req;
  logic                               tx_active;
  logic                               tx_aborted;
  logic                               tx_commit;
  logic                               tx_gang_clear;
  logic                               tx_abort;
  logic                               victim_hold;
  logic                               gate_en;
  logic          [    DepthWidth-1:0] tx_depth;
  logic                               commit_event;
  logic                               abort_event;
  adl_cause_e                         abort_cause;
  logic          [AbortCodeWidth-1:0] abort_code;

  // the snoop unit holds a conflict in S1 or S2
  assign conflict_pending = s1_conflict || conflict_valid;

  adl_txc #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctrl_req_valid_i  (ctrl_req_valid),
      .ctrl_req_ready_o  (ctrl_req_ready),
      .ctrl_req_i        (ctrl_req),
      .ctrl_rsp_valid_o  (ctrl_rsp_valid),
      .ctrl_rsp_o        (ctrl_rsp),
      .abort_valid_o     (abort_valid),
      .abort_ready_i     (abort_ready),
      .abort_o           (abort_report),
      .irq_i             (irq),
      .sb_empty_i        (sb_empty),
      .pipe_busy_i       (pipe_busy),
      .miss_busy_i       (miss_busy),
      .capacity_abort_i  (capacity_abort),
      .conflict_valid_i  (conflict_valid),
      .conflict_cause_i  (conflict_cause),
      .conflict_pending_i(conflict_pending),
      .drain_req_o       (drain_req),
      .tx_active_o       (tx_active),
      .tx_aborted_o      (tx_aborted),
      .tx_commit_o       (tx_commit),
      .tx_gang_clear_o   (tx_gang_clear),
      .tx_abort_o        (tx_abort),
      .victim_hold_o     (victim_hold),
      .gate_en_o         (gate_en),
      .tx_depth_o        (tx_depth),
      .commit_event_o    (commit_event),
      .abort_event_o     (abort_event),
      .abort_cause_o     (abort_cause),
      .abort_code_o      (abort_code)
  );

  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "TEST FAILED: tb_txc, too many errors");
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // reference model, stepped at each rising edge from the inputs of the cycle
  typedef enum {
    MIdle,
    MActive,
    MCommit,
    MAborted
  } model_state_e;

  model_state_e                       m_state;
  bit                                 m_was_busy;
  int                                 m_depth;
  adl_cause_e                         m_cause;
  bit                                 m_irq;
  bit                                 m_ready;
  bit                                 m_op_valid;
  adl_ctrl_op_e                       m_op;
  logic          [AbortCodeWidth-1:0] m_code;
  bit                                 m_rsp_valid;
  adl_ctrl_rsp_t                      m_rsp;
  bit                                 check_on = 1'b1;

  // events seen by the model, for the reach checks of the random phase
  int                                 cov_commits;
  int                                 cov_nesting;
  int                                 cov_explicit;
  int                                 cov_async         [NumCauses];
  int                                 cov_async_with_op;
  int                                 cov_op_in_aborted;
  int                                 cov_commit_held;
  int                                 cov_report_held;
  int                                 cov_masked;
  int                                 cov_fast;

  function automatic adl_ctrl_rsp_t answer(input adl_ctrl_status_e status, input int depth,
                                           input adl_cause_e cause, input logic [7:0] code);
    adl_ctrl_rsp_t rsp;
    rsp.status = status;
    rsp.depth  = DepthWidth'(depth);
    rsp.cause  = cause;
    rsp.code   = code;
    return rsp;
  endfunction

  task automatic model_reset();
    m_state     = MIdle;
    m_was_busy  = 1'b0;
    m_depth     = 0;
    m_cause     = CauseNone;
    m_irq       = 1'b0;
    m_ready     = 1'b0;
    m_op_valid  = 1'b0;
    m_op        = CtrlFence;
    m_code      = '0;
    m_rsp_valid = 1'b0;
    m_rsp       = '0;
  endtask

  function automatic void expect_bit(input string name, input logic actual, input bit expected);
    if (actual !== expected) fail($sformatf("%s is %b, model %b", name, actual, expected));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else if (check_on) begin
      bit drained, async, commit_go, sync, done, accept, fast;
      adl_cause_e acause, scause;
      model_state_e next_state;
      int next_depth;
      adl_cause_e next_cause;
      adl_ctrl_rsp_t rsp;
      bit x_drain_req;

      // abort sources, commit condition and op outcome of this cycle
      drained = sb_empty && !pipe_busy && !miss_busy;
      async = m_state == MActive && (conflict_valid || capacity_abort || m_irq);
      acause = conflict_valid ? conflict_cause : capacity_abort ? CauseCapacity : CauseInterrupt;
      commit_go = m_op_valid && m_op == CtrlCommit && m_state == MActive && m_depth == 1 &&
          drained && !conflict_pending && !async;
      sync = 1'b0;
      scause = CauseNone;
      done = 1'b0;
      next_state = m_state;
      next_depth = m_depth;
      next_cause = m_cause;
      rsp = answer(StatusOk, m_depth, CauseNone, 8'h00);
      if (async) begin
        next_state = MAborted;
        next_depth = 0;
        next_cause = acause;
      end
      if (m_op_valid) begin
        case (m_state)
          MIdle: begin
            if (m_op == CtrlBegin && sb_empty) begin
              done = 1'b1;
              next_state = MActive;
              next_depth = 1;
              rsp = answer(StatusOk, 1, CauseNone, 8'h00);
            end else if (m_op == CtrlFence && sb_empty) begin
              done = 1'b1;
              rsp  = answer(StatusOk, 0, CauseNone, 8'h00);
            end else if (m_op inside {CtrlCommit, CtrlAbort}) begin
              done = 1'b1;
              rsp  = answer(StatusError, 0, CauseNone, 8'h00);
            end
          end
          MActive: begin
            if (m_op == CtrlFence) begin
              done = sb_empty;
              rsp  = answer(StatusOk, next_depth, CauseNone, 8'h00);
            end else if (async) begin
              done = 1'b1;
              rsp  = answer(StatusAborted, 0, acause, 8'h00);
            end else if (m_op == CtrlBegin && m_depth == MaxNesting) begin
              done = 1'b1;
              sync = 1'b1;
              scause = CauseNesting;
              rsp = answer(StatusAborted, 0, CauseNesting, 8'h00);
            end else if (m_op == CtrlBegin) begin
              done = 1'b1;
              next_depth = m_depth + 1;
              rsp = answer(StatusOk, m_depth + 1, CauseNone, 8'h00);
            end else if (m_op == CtrlAbort) begin
              done = 1'b1;
              sync = 1'b1;
              scause = CauseExplicit;
              rsp = answer(StatusAborted, 0, CauseExplicit, m_code);
            end else if (m_depth > 1) begin
              done = 1'b1;
              next_depth = m_depth - 1;
              rsp = answer(StatusOk, m_depth - 1, CauseNone, 8'h00);
            end else if (commit_go) begin
              next_state = MCommit;
              next_depth = 0;
            end
          end
          MCommit: begin
            done = 1'b1;
            next_state = MIdle;
            rsp = answer(StatusOk, 0, CauseNone, 8'h00);
          end
          default: begin
            done = m_op != CtrlFence || sb_empty;
            rsp = m_op == CtrlFence ? answer(StatusOk, 0, CauseNone, 8'h00) :
                answer(StatusAborted, 0, m_cause, 8'h00);
          end
        endcase
      end
      if (sync) begin
        next_state = MIdle;
        next_depth = 0;
      end
      if (m_state == MAborted && abort_ready) next_state = MIdle;
      x_drain_req = m_op_valid && (m_op == CtrlFence || (m_op == CtrlBegin && m_state == MIdle) ||
                                   (m_op == CtrlCommit && m_state == MActive && m_depth == 1));

      // outputs of this cycle
      expect_bit("ctrl_req_ready_o", ctrl_req_ready, m_ready);
      expect_bit("ctrl_rsp_valid_o", ctrl_rsp_valid, m_rsp_valid);
      if (m_rsp_valid && ctrl_rsp !== m_rsp) begin
        fail($sformatf(
             "response %s depth %0d %s code %02h, model %s depth %0d %s code %02h",
             ctrl_rsp.status.name(),
             ctrl_rsp.depth,
             ctrl_rsp.cause.name(),
             ctrl_rsp.code,
             m_rsp.status.name(),
             m_rsp.depth,
             m_rsp.cause.name(),
             m_rsp.code
             ));
      end
      expect_bit("abort_valid_o", abort_valid, m_state == MAborted);
      if (m_state == MAborted && abort_report.cause !== m_cause) begin
        fail($sformatf("abort report %s, model %s", abort_report.cause.name(), m_cause.name()));
      end
      expect_bit("tx_active_o", tx_active, m_state == MActive);
      expect_bit("tx_aborted_o", tx_aborted, m_state == MAborted);
      expect_bit("tx_commit_o", tx_commit, commit_go);
      expect_bit("tx_gang_clear_o", tx_gang_clear, m_state == MCommit);
      expect_bit("victim_hold_o", victim_hold, commit_go || m_state == MCommit);
      expect_bit("tx_abort_o", tx_abort, async || sync);
      expect_bit("drain_req_o", drain_req, x_drain_req);
      expect_bit("gate_en_o", gate_en, m_state != MIdle || m_was_busy);
      expect_bit("commit_event_o", commit_event, m_state == MCommit);
      expect_bit("abort_event_o", abort_event, async || sync);
      if (async || sync) begin
        if (abort_cause !== (async ? acause : scause)) begin
          fail($sformatf(
               "abort event cause %s, model %s",
               abort_cause.name(),
               async ? acause.name() : scause.name()
               ));
        end
        if (abort_code !== (!async && scause == CauseExplicit ? m_code : 8'h00)) begin
          fail($sformatf("abort event code %02h", abort_code));
        end
      end
      if (int'(tx_depth) != m_depth) fail($sformatf("depth %0d, model %0d", tx_depth, m_depth));

      // reach counts
      if (m_state == MCommit) cov_commits++;
      if (sync && scause == CauseNesting) cov_nesting++;
      if (sync && scause == CauseExplicit) cov_explicit++;
      if (async) cov_async[int'(acause)]++;
      if (async && m_op_valid) cov_async_with_op++;
      if (m_op_valid && m_state == MAborted) cov_op_in_aborted++;
      if (m_op_valid && m_op == CtrlCommit && m_state == MActive && m_depth == 1 && drained &&
          conflict_pending && !async) begin
        cov_commit_held++;
      end
      if (m_state == MAborted && !abort_ready) cov_report_held++;
      if (m_state == MCommit && (conflict_valid || capacity_abort || m_irq)) cov_masked++;

      // nested ops and ops with a known answer finish in their acceptance cycle
      accept = ctrl_req_valid && m_ready;
      fast   = 1'b0;
      if (accept) begin
        case (m_state)
          MIdle: fast = ctrl_req.op inside {CtrlCommit, CtrlAbort};
          MActive: begin
            fast = (ctrl_req.op == CtrlBegin && m_depth < MaxNesting) ||
                (ctrl_req.op == CtrlCommit && m_depth > 1);
          end
          MAborted: fast = ctrl_req.op != CtrlFence;
          default: fast = 1'b0;
        endcase
      end
      if (fast) begin
        if (m_state == MIdle) begin
          rsp = answer(StatusError, 0, CauseNone, 8'h00);
        end else if (m_state == MAborted) begin
          rsp = answer(StatusAborted, 0, m_cause, 8'h00);
        end else if (async) begin
          rsp = answer(StatusAborted, 0, acause, 8'h00);
        end else begin
          next_depth = ctrl_req.op == CtrlBegin ? m_depth + 1 : m_depth - 1;
          rsp = answer(StatusOk, next_depth, CauseNone, 8'h00);
        end
        cov_fast++;
      end

      // state at the edge
      m_ready = !(accept || m_op_valid);
      m_rsp_valid = (m_op_valid && done) || fast;
      if (m_rsp_valid) m_rsp = rsp;
      if (accept && !fast) begin
        m_op_valid = 1'b1;
        m_op = ctrl_req.op;
        m_code = ctrl_req.code;
      end else if (done) begin
        m_op_valid = 1'b0;
      end
      m_was_busy = m_state != MIdle;
      m_state = next_state;
      m_depth = next_depth;
      m_cause = next_cause;
      m_irq = irq;
    end
  end

  // environment, changed only at falling edges
  task automatic env_quiet();
    sb_empty       = 1'b1;
    pipe_busy      = 1'b0;
    miss_busy      = 1'b0;
    capacity_abort = 1'b0;
    conflict_valid = 1'b0;
    conflict_cause = CauseConflict;
    s1_conflict    = 1'b0;
    irq            = 1'b0;
    abort_ready    = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    ctrl_req_valid = 1'b0;
    ctrl_req = '0;
    env_quiet();
    idle(3);
    if (ctrl_req_ready || ctrl_rsp_valid || abort_valid || gate_en || tx_abort || drain_req) begin
      fail("an output is high in reset");
    end
    rst_n = 1'b1;
    idle(2);
  endtask

  // core side: present, hold until accepted, then wait for the answer
  int accepted_at;
  int answered_at;

  task automatic present(input adl_ctrl_op_e kind, input logic [7:0] code);
    ctrl_req_valid = 1'b1;
    ctrl_req.op = kind;
    ctrl_req.code = code;
    do @(posedge clk); while (!ctrl_req_ready);
    accepted_at = cycle;
    @(negedge clk);
    ctrl_req_valid = 1'b0;
    ctrl_req = '0;
  endtask

  task automatic wait_answer(output adl_ctrl_rsp_t rsp);
    do @(posedge clk); while (!ctrl_rsp_valid);
    answered_at = cycle;
    rsp = ctrl_rsp;
    @(negedge clk);
  endtask

  task automatic run_op(input adl_ctrl_op_e kind, input logic [7:0] code,
                        output adl_ctrl_rsp_t rsp);
    present(kind, code);
    wait_answer(rsp);
  endtask

  task automatic expect_op(input adl_ctrl_op_e kind, input logic [7:0] code,
                           input adl_ctrl_status_e status, input int depth, input adl_cause_e cause,
                           input logic [7:0] rsp_code, input string what);
    adl_ctrl_rsp_t rsp;
    run_op(kind, code, rsp);
    if (rsp.status != status || int'(rsp.depth) != depth || rsp.cause != cause ||
        rsp.code != rsp_code) begin
      fail($sformatf(
           "%s: %s answered %s depth %0d %s code %02h, expected %s depth %0d %s code %02h",
           what,
           kind.name(),
           rsp.status.name(),
           rsp.depth,
           rsp.cause.name(),
           rsp.code,
           status.name(),
           depth,
           cause.name(),
           rsp_code
           ));
    end
  endtask

  // counts of unit controls between two points of a case
  int abort_pulses;
  int commit_cycles;
  int gang_cycles;
  int reports;

  always @(posedge clk) begin
    if (rst_n) begin
      abort_pulses += int'(tx_abort);
      commit_cycles += int'(tx_commit);
      gang_cycles += int'(tx_gang_clear);
      reports += int'(abort_valid && abort_ready);
    end
  end

  task automatic clear_counts();
    abort_pulses = 0;
    commit_cycles = 0;
    gang_cycles = 0;
    reports = 0;
  endtask

  task automatic begin_to(input int depth);
    for (int d = 1; d <= depth; d++) begin
      expect_op(CtrlBegin, 8'h00, StatusOk, d, CauseNone, 8'h00, "begin");
    end
  endtask

  // plain ops, and begin waiting for the store buffer
  task automatic case_plain();
    do_reset();
    clear_counts();
    expect_op(CtrlCommit, 8'h11, StatusError, 0, CauseNone, 8'h00, "commit at depth 0");
    expect_op(CtrlAbort, 8'h22, StatusError, 0, CauseNone, 8'h00, "abort at depth 0");
    sb_empty = 1'b0;
    fork
      expect_op(CtrlFence, 8'h00, StatusOk, 0, CauseNone, 8'h00, "fence");
      begin
        idle(6);
        if (!drain_req || ctrl_rsp_valid) fail("fence did not wait for the store buffer");
        sb_empty = 1'b1;
      end
    join
    sb_empty = 1'b0;
    fork
      expect_op(CtrlBegin, 8'h00, StatusOk, 1, CauseNone, 8'h00, "begin after the drain");
      begin
        idle(5);
        if (!drain_req || tx_active) fail("begin did not wait for the store buffer");
        sb_empty = 1'b1;
      end
    join
    if (!tx_active || !gate_en || tx_depth != 1) fail("begin did not enter ACTIVE at depth 1");
    if (abort_pulses != 0 || commit_cycles != 0) fail("plain ops raised a commit or an abort");
  endtask

  // nesting to the limit and the overflow abort
  task automatic case_nesting();
    do_reset();
    clear_counts();
    begin_to(MaxNesting);
    if (tx_depth != DepthWidth'(MaxNesting)) fail("depth output at the limit");
    expect_op(CtrlCommit, 8'h00, StatusOk, MaxNesting - 1, CauseNone, 8'h00, "nested commit");
    expect_op(CtrlBegin, 8'h00, StatusOk, MaxNesting, CauseNone, 8'h00, "begin back to the limit");
    if (abort_pulses != 0 || commit_cycles != 0) fail("nesting raised a commit or an abort");
    expect_op(CtrlBegin, 8'h00, StatusAborted, 0, CauseNesting, 8'h00, "begin beyond the limit");
    if (abort_pulses != 1) fail($sformatf("nesting abort gave %0d abort edges", abort_pulses));
    if (tx_active || tx_aborted || abort_valid) fail("nesting abort did not return to IDLE");
    idle(1);
    if (gate_en) fail("gated clock still on two cycles after the nesting abort");
    expect_op(CtrlCommit, 8'h00, StatusError, 0, CauseNone, 8'h00, "commit after the abort");
    if (reports != 0) fail("nesting abort reported on the abort port");
  endtask

  // explicit abort echoes its code
  task automatic case_explicit();
    do_reset();
    clear_counts();
    begin_to(3);
    expect_op(CtrlAbort, 8'h5A, StatusAborted, 0, CauseExplicit, 8'h5A, "explicit abort");
    if (abort_pulses != 1 || reports != 0) fail("explicit abort edges or reports");
    if (tx_active || abort_valid) fail("explicit abort did not return to IDLE");
    begin_to(1);
    expect_op(CtrlAbort, 8'hFF, StatusAborted, 0, CauseExplicit, 8'hFF, "explicit abort, code FF");
  endtask

  // asynchronous aborts of each cause, held until the core takes them
  task automatic async_abort(input adl_cause_e cause, input int hold);
    int raised;
    int seen;
    begin_to(2);
    clear_counts();
    @(negedge clk);
    case (cause)
      CauseConflict, CauseNontxConflict: begin
        conflict_valid = 1'b1;
        conflict_cause = cause;
      end
      CauseCapacity: capacity_abort = 1'b1;
      default: irq = 1'b1;
    endcase
    @(posedge clk);
    raised = cycle;
    @(negedge clk);
    conflict_valid = 1'b0;
    capacity_abort = 1'b0;
    while (!abort_valid) @(negedge clk);
    @(posedge clk);
    seen = cycle;
    if (cause inside {CauseConflict, CauseNontxConflict}) begin
      if (seen - raised != ConflictTarget) begin
        fail($sformatf("conflict to abort_valid_o took %0d cycles", seen - raised));
      end
      $display("MEASURE txc conflict_valid to abort_valid_o: %0d cycle(s), target %0d (%s)",
               seen - raised, ConflictTarget, cause.name());
    end else if (seen - raised != (cause == CauseInterrupt ? 2 : 1)) begin
      fail($sformatf("%s to abort_valid_o took %0d cycles", cause.name(), seen - raised));
    end
    @(negedge clk);
    irq = 1'b0;
    for (int i = 0; i < hold; i++) begin
      if (!abort_valid || abort_report.cause != cause || !tx_aborted || tx_active) begin
        fail($sformatf("abort report for %s not held", cause.name()));
      end
      @(negedge clk);
    end

    // ops in ABORTED are answered with the pending cause and change nothing
    expect_op(CtrlBegin, 8'h00, StatusAborted, 0, cause, 8'h00, "begin while aborted");
    expect_op(CtrlCommit, 8'h00, StatusAborted, 0, cause, 8'h00, "commit while aborted");
    expect_op(CtrlAbort, 8'h33, StatusAborted, 0, cause, 8'h00, "abort while aborted");
    expect_op(CtrlFence, 8'h00, StatusOk, 0, CauseNone, 8'h00, "fence while aborted");
    if (!abort_valid || abort_report.cause != cause) fail("abort report changed by ops");
    abort_ready = 1'b1;
    @(negedge clk);
    abort_ready = 1'b0;
    if (abort_valid || tx_aborted) fail("abort report not dropped after it was taken");
    if (abort_pulses != 1 || reports != 1) begin
      fail($sformatf("%s: %0d abort edges and %0d reports", cause.name(), abort_pulses, reports));
    end
    expect_op(CtrlBegin, 8'h00, StatusOk, 1, CauseNone, 8'h00, "begin after the report");
    expect_op(CtrlAbort, 8'h00, StatusAborted, 0, CauseExplicit, 8'h00, "close");
  endtask

  task automatic case_async();
    do_reset();
    async_abort(CauseConflict, 10);
    async_abort(CauseNontxConflict, 0);
    async_abort(CauseCapacity, 3);
    async_abort(CauseInterrupt, 5);

    // an abort report taken in its first cycle
    begin_to(1);
    clear_counts();
    @(negedge clk);
    conflict_valid = 1'b1;
    abort_ready = 1'b1;
    @(negedge clk);
    conflict_valid = 1'b0;
    if (!abort_valid) fail("no report after a conflict");
    @(negedge clk);
    abort_ready = 1'b0;
    if (abort_valid || reports != 1) fail("report taken at once not dropped");

    // irq outside a transaction does nothing
    irq = 1'b1;
    idle(4);
    if (tx_abort || abort_valid || gate_en) fail("irq acted outside a transaction");
    irq = 1'b0;
    idle(1);
  endtask

  // begin and commit racing an asynchronous abort
  task automatic case_race();
    adl_ctrl_rsp_t rsp;
    do_reset();

    // nested begin accepted in the cycle of the conflict
    begin_to(2);
    clear_counts();
    while (!ctrl_req_ready) @(negedge clk);
    fork
      begin
        present(CtrlBegin, 8'h00);
        wait_answer(rsp);
      end
      begin
        conflict_valid = 1'b1;
        @(negedge clk);
        conflict_valid = 1'b0;
      end
    join
    if (accepted_at + 1 != answered_at) fail("race: nested begin not answered in the next cycle");
    if (rsp.status != StatusAborted || rsp.cause != CauseConflict || rsp.depth != 0) begin
      fail($sformatf(
           "race: begin with the conflict answered %s %s", rsp.status.name(), rsp.cause.name()));
    end
    if (tx_active || !abort_valid) fail("race: a transaction started after the abort");
    abort_ready = 1'b1;
    @(negedge clk);
    abort_ready = 1'b0;
    if (abort_pulses != 1 || reports != 1) fail("race: not one abort and one report");

    // a nested begin answered just before a capacity abort keeps its OK, and the report follows
    begin_to(1);
    clear_counts();
    while (!ctrl_req_ready) @(negedge clk);
    fork
      begin
        present(CtrlBegin, 8'h00);
        wait_answer(rsp);
      end
      begin
        @(negedge clk);
        capacity_abort = 1'b1;
        @(negedge clk);
        capacity_abort = 1'b0;
      end
    join
    if (rsp.status != StatusOk || rsp.depth != 2) fail("race: begin before capacity");
    if (!abort_valid || abort_report.cause != CauseCapacity) fail("race: capacity not reported");
    abort_ready = 1'b1;
    @(negedge clk);
    abort_ready = 1'b0;
    if (abort_pulses != 1 || reports != 1) fail("race: capacity not one abort and one report");

    // begin at the limit acted on in the cycle of an irq: the irq is the one report
    begin_to(MaxNesting);
    clear_counts();
    while (!ctrl_req_ready) @(negedge clk);
    irq = 1'b1;
    present(CtrlBegin, 8'h00);
    wait_answer(rsp);
    irq = 1'b0;
    if (accepted_at + 2 != answered_at) fail("race: begin at the limit not answered in two cycles");
    if (rsp.status != StatusAborted || rsp.cause != CauseInterrupt || rsp.depth != 0) begin
      fail(
          $sformatf(
          "race: begin at the limit with an irq answered %s %s", rsp.status.name(), rsp.cause.name()
          ));
    end
    if (!abort_valid) fail("race: irq lost to the nesting abort");
    abort_ready = 1'b1;
    @(negedge clk);
    abort_ready = 1'b0;
    if (abort_pulses != 1 || reports != 1) fail("race: nesting and irq counted twice");

    // explicit abort acted on in the cycle of a conflict: the conflict is the one report
    begin_to(1);
    clear_counts();
    while (!ctrl_req_ready) @(negedge clk);
    fork
      begin
        present(CtrlAbort, 8'h77);
        wait_answer(rsp);
      end
      begin
        @(negedge clk);
        conflict_valid = 1'b1;
        conflict_cause = CauseNontxConflict;
        @(negedge clk);
        conflict_valid = 1'b0;
        conflict_cause = CauseConflict;
      end
    join
    if (rsp.status != StatusAborted || rsp.cause != CauseNontxConflict || rsp.code != 0) begin
      fail("race: explicit abort with a conflict");
    end
    if (!abort_valid) fail("race: conflict lost to the explicit abort");
    abort_ready = 1'b1;
    @(negedge clk);
    abort_ready = 1'b0;
    if (abort_pulses != 1 || reports != 1) fail("race: explicit and conflict counted twice");

    // outermost commit waiting for the drain meets a conflict
    begin_to(1);
    clear_counts();
    pipe_busy = 1'b1;
    fork
      begin
        present(CtrlCommit, 8'h00);
        wait_answer(rsp);
      end
      begin
        idle(4);
        conflict_valid = 1'b1;
        pipe_busy = 1'b0;
        @(negedge clk);
        conflict_valid = 1'b0;
      end
    join
    if (rsp.status != StatusAborted || rsp.cause != CauseConflict)
      fail("race: commit with conflict");
    if (commit_cycles != 0) fail("race: commit started in the cycle of the conflict");
    abort_ready = 1'b1;
    @(negedge clk);
    abort_ready = 1'b0;

    // commit accepted while the report is pending
    begin_to(1);
    @(negedge clk);
    irq = 1'b1;
    @(negedge clk);
    irq = 1'b0;
    expect_op(CtrlCommit, 8'h00, StatusAborted, 0, CauseInterrupt, 8'h00, "commit after irq");
    abort_ready = 1'b1;
    @(negedge clk);
    abort_ready = 1'b0;
  endtask

  // the outermost commit waits for each busy input and for a pending conflict
  task automatic commit_wait(input int which);
    adl_ctrl_rsp_t rsp;
    int released;
    begin_to(2);
    expect_op(CtrlCommit, 8'h00, StatusOk, 1, CauseNone, 8'h00, "inner commit");
    clear_counts();
    case (which)
      0: sb_empty = 1'b0;
      1: pipe_busy = 1'b1;
      2: miss_busy = 1'b1;
      default: s1_conflict = 1'b1;
    endcase
    fork
      begin
        present(CtrlCommit, 8'h00);
        wait_answer(rsp);
      end
      begin
        idle(7);
        if (commit_cycles != 0 || !drain_req || ctrl_rsp_valid) begin
          fail($sformatf("commit did not wait for input %0d", which));
        end
        env_quiet();
        @(posedge clk);
        released = cycle;
        if (!tx_commit || !victim_hold || tx_gang_clear) fail("first commit cycle");
        @(posedge clk);
        if (tx_commit || !tx_gang_clear || !victim_hold || !commit_event) begin
          fail("second commit cycle");
        end
      end
    join
    if (answered_at - released != CommitTarget) begin
      fail($sformatf("commit answered %0d cycles after the drain", answered_at - released));
    end
    if (which == 0) begin
      $display("MEASURE txc commit answer after the drain: %0d cycle(s), target %0d",
               answered_at - released, CommitTarget);
    end
    if (rsp.status != StatusOk || rsp.depth != 0) fail("outermost commit answer");
    if (commit_cycles != 1 || gang_cycles != 1 || abort_pulses != 0) fail("commit cycle counts");
    if (tx_active || tx_commit || gate_en) fail("state or gated clock after the commit");
  endtask

  task automatic case_commit();
    do_reset();
    for (int which = 0; which < 4; which++) commit_wait(which);

    // a conflict still in S2 holds the commit too, and wins
    begin_to(1);
    clear_counts();
    s1_conflict = 1'b1;
    fork
      expect_op(CtrlCommit, 8'h00, StatusAborted, 0, CauseConflict, 8'h00,
                "commit with S1 conflict");
      begin
        idle(4);
        s1_conflict = 1'b0;
        conflict_valid = 1'b1;
        @(negedge clk);
        conflict_valid = 1'b0;
      end
    join
    if (commit_cycles != 0) fail("commit with a conflict moving to S2");
    abort_ready = 1'b1;
    @(negedge clk);
    abort_ready = 1'b0;
  endtask

  // abort sources are ignored in both commit cycles and after them
  task automatic case_masking();
    adl_ctrl_rsp_t rsp;
    do_reset();
    begin_to(1);
    clear_counts();
    while (!ctrl_req_ready) @(negedge clk);
    fork
      begin
        present(CtrlCommit, 8'h00);
        wait_answer(rsp);
      end
      begin
        // accepted at the next edge and acted on in the cycle after; irq is seen a cycle late
        @(negedge clk);
        if (!tx_commit || tx_gang_clear) fail("masking: commit did not start at once");
        irq = 1'b1;
        @(negedge clk);
        if (!tx_gang_clear) fail("masking: no second commit cycle");
        capacity_abort = 1'b1;
        conflict_valid = 1'b1;
        @(negedge clk);
        idle(2);
        capacity_abort = 1'b0;
        conflict_valid = 1'b0;
        irq = 1'b0;
      end
    join
    if (rsp.status != StatusOk) fail("masking: commit did not complete");
    if (abort_pulses != 0 || abort_valid || reports != 0) fail("masking: abort in commit cycles");
    idle(3);
  endtask

  // reset in the middle of a transaction and of a pending report
  task automatic case_reset();
    do_reset();
    begin_to(4);
    do_reset();
    if (tx_active || tx_depth != 0) fail("reset left a transaction");
    begin_to(1);
    @(negedge clk);
    conflict_valid = 1'b1;
    @(negedge clk);
    conflict_valid = 1'b0;
    if (!abort_valid) fail("no report before the reset");
    do_reset();
    if (abort_valid || tx_aborted) fail("reset left a report");
    begin_to(1);
    expect_op(CtrlCommit, 8'h00, StatusOk, 0, CauseNone, 8'h00, "commit after reset");
  endtask

  // random traffic against the model
  bit took;

  always @(posedge clk) took <= ctrl_req_valid && ctrl_req_ready;

  // segments of plain mixes, deep nesting and rare aborts, each with its own weights
  task automatic case_random();
    int stretch;
    int mode;
    int begin_weight, commit_weight, abort_weight, async_rate, irq_rate;
    bit op_out;
    do_reset();
    stretch = 0;
    op_out  = 1'b0;
    for (int i = 0; i < RandomCycles; i++) begin
      if (i % 1000 == 0) begin
        mode = $urandom % 3;
        begin_weight = mode == 1 ? 75 : 45;
        commit_weight = mode == 1 ? 12 : 35;
        abort_weight = mode == 1 ? 3 : 10;
        async_rate = mode == 0 ? 30 : 4;
        irq_rate = mode == 0 ? 20 : 2;
        irq = 1'b0;
      end
      @(negedge clk);
      if (took) begin
        ctrl_req_valid = 1'b0;
        op_out = 1'b1;
      end
      if (ctrl_rsp_valid) op_out = 1'b0;
      if (!ctrl_req_valid && !op_out && chance(30)) begin
        int pick = $urandom % 100;
        ctrl_req_valid = 1'b1;
        ctrl_req.op = pick < begin_weight ? CtrlBegin :
            pick < begin_weight + commit_weight ? CtrlCommit :
            pick < begin_weight + commit_weight + abort_weight ? CtrlAbort : CtrlFence;
        ctrl_req.code = 8'($urandom);
      end
      if (stretch == 0) begin
        stretch = 1 + $urandom % 6;
        sb_empty = chance(70);
        pipe_busy = chance(25);
        miss_busy = chance(15);
        s1_conflict = chance(10);
      end
      stretch--;
      conflict_valid = ($urandom % 1000) < async_rate;
      conflict_cause = chance(50) ? CauseConflict : CauseNontxConflict;
      capacity_abort = ($urandom % 1000) < async_rate;
      if (($urandom % 1000) < irq_rate) irq = !irq;
      abort_ready = chance(40);
    end
    @(negedge clk);
    ctrl_req_valid = 1'b0;
    env_quiet();
    abort_ready = 1'b1;
    idle(20);
  endtask

  initial begin
    rst_n = 1'b0;
    ctrl_req_valid = 1'b0;
    ctrl_req = '0;
    env_quiet();
    cov_commits  = 0;
    cov_nesting  = 0;
    cov_explicit = 0;
    foreach (cov_async[c]) cov_async[c] = 0;
    cov_async_with_op = 0;
    cov_op_in_aborted = 0;
    cov_commit_held = 0;
    cov_report_held = 0;
    cov_masked = 0;

    case_plain();
    case_nesting();
    case_explicit();
    case_async();
    case_race();
    case_commit();
    case_masking();
    case_reset();

    cov_commits  = 0;
    cov_nesting  = 0;
    cov_explicit = 0;
    foreach (cov_async[c]) cov_async[c] = 0;
    cov_async_with_op = 0;
    cov_op_in_aborted = 0;
    cov_commit_held = 0;
    cov_report_held = 0;
    cov_masked = 0;
    cov_fast = 0;
    case_random();
    $display("random: %0d commits, %0d nesting, %0d explicit, async %0d %0d %0d %0d", cov_commits,
             cov_nesting, cov_explicit, cov_async[CauseConflict], cov_async[CauseCapacity],
             cov_async[CauseNontxConflict], cov_async[CauseInterrupt]);
    $display(
        "random: %0d aborts with an op, %0d ops while aborted, %0d commits held, %0d reports held, %0d masked",
        cov_async_with_op, cov_op_in_aborted, cov_commit_held, cov_report_held, cov_masked);
    $display("random: %0d ops answered in their acceptance cycle", cov_fast);
    if (cov_commits < 20 || cov_nesting < 5 || cov_explicit < 20 || cov_async[CauseConflict] < 20 ||
        cov_async[CauseCapacity] < 20 || cov_async[CauseNontxConflict] < 20 ||
        cov_async[CauseInterrupt] < 20 || cov_async_with_op < 20 || cov_op_in_aborted < 20 ||
        cov_commit_held < 20 || cov_report_held < 20 || cov_masked < 5 || cov_fast < 100) begin
      fail("a listed case was not reached in the random phase");
    end

    if (errors != 0) $fatal(1, "TEST FAILED: tb_txc, %0d errors", errors);
    $display("TEST PASSED: tb_txc");
    $finish;
  end

endmodule
