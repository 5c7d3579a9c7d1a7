module tb_core
  import adl_pkg::*;
  import tb_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,

  output logic           ld_req_valid_o,
  input  logic           ld_req_ready_i,
  output adl_load_req_t  ld_req_o,
  input  logic           ld_rsp_valid_i,
  input  adl_load_rsp_t  ld_rsp_i,

  output logic           st_req_valid_o,
  input  logic           st_req_ready_i,
  output adl_store_req_t st_req_o,

  output logic           ctrl_req_valid_o,
  input  logic           ctrl_req_ready_i,
  output adl_ctrl_req_t  ctrl_req_o,
  input  logic           ctrl_rsp_valid_i,
  input  adl_ctrl_rsp_t  ctrl_rsp_i,

  input  logic           abort_valid_i,
  output logic           abort_ready_o,
  input  adl_abort_t     abort_i,
  output logic           irq_o
);

  localparam int unsigned NumIds = 2 ** LoadIdWidth;

  // An access is presented once every earlier control op is answered, this core has accepted
  // at least after_loads loads and after_stores stores, and gap more cycles have passed.
  typedef struct {
    dw_t             dw;
    logic [7:0]      be;
    int unsigned     gap;
    int unsigned     epoch;
    longint unsigned after_loads;
    longint unsigned after_stores;
    int unsigned     txn;
    longint unsigned order;
    bit              in_order;
  } access_t;

  typedef struct {
    int              id;
    dw_t             dw;
    logic [7:0]      be;
    longint unsigned accepted;
    longint unsigned answered;
    bit              error;
    logic [63:0]     data;
  } load_record_t;

  typedef struct {
    dw_t             dw;
    logic [7:0]      be;
    logic [63:0]     data;
    longint unsigned accepted;
  } store_record_t;

  typedef struct {
    adl_ctrl_op_e op;
    logic [7:0]   code;
    int unsigned  txn;
    int unsigned  number;
  } control_t;

  // knobs
  int unsigned irq_permille = 0;
  int unsigned irq_pulse_permille = 0;
  int unsigned irq_pulse_max = 4;
  int unsigned abort_ready_permille = 1000;
  int unsigned abort_delay_min = 0;
  int unsigned abort_delay_max = 0;
  int unsigned abort_ready_early_permille = 0;
  bit          tx_trace = 1'b0;

  access_t  load_queue[$];
  access_t  store_queue[$];
  control_t ctrl_queue[$];
  int unsigned ctrl_enqueued = 0;
  int unsigned ctrl_done = 0;

  // presentation state
  bit              load_presented = 1'b0;
  bit              store_presented = 1'b0;
  bit              ctrl_presented = 1'b0;
  bit              ctrl_waiting = 1'b0;
  control_t        ctrl_current;
  longint unsigned ctrl_seq = 0;

  bit              outstanding[NumIds];
  longint unsigned accepted_at[NumIds];

  // Transactions as the program writes them. Every access and control op carries the id of
  // the transaction it belongs to, so the rest of one that aborted is never presented.
  int unsigned     program_depth = 0;
  int unsigned     program_txn = 0;
  int unsigned     next_txn = 1;
  bit              reset_closed[int unsigned];
  int unsigned     load_presented_txn = 0;
  int unsigned     store_presented_txn = 0;
  longint unsigned program_order = 0;
  longint unsigned load_presented_order = 0;
  longint unsigned store_presented_order = 0;

  // transactions at run time
  core_tx_state_e  ctrl_state = CoreIdle;
  int unsigned     ctrl_depth = 0;
  bit              abort_was_valid = 1'b0;
  adl_abort_t      abort_held;
  bit              abort_wait_armed = 1'b0;
  int unsigned     abort_wait = 0;
  bit              early_ready = 1'b0;
  int unsigned     irq_pulse_left = 0;
  bit              irq_forced = 1'b0;
  bit              irq_level = 1'b0;
  longint unsigned irq_last_high = 0;
  longint unsigned irq_in_commit_wait = 0;
  longint unsigned irq_commit_waits = 0;
  longint unsigned tx_cycles = 0;
  longint unsigned aborted_cycles = 0;
  bit              abort_taken_now = 1'b0;
  longint unsigned fences_in_tx_depth_zero = 0;
  longint unsigned fences_in_tx_depth_kept = 0;
  longint unsigned reports_taken_at_rise = 0;
  longint unsigned reports_taken_later = 0;
  longint unsigned async_aborts = 0;
  int unsigned     last_commit_latency = 0;
  int unsigned     max_commit_latency = 0;
  longint unsigned last_abort_accepted = 0;
  bit              withdraw_load = 1'b0;
  bit              withdraw_store = 1'b0;
  bit              withdraw_ctrl = 1'b0;

  // statistics
  longint unsigned loads_accepted = 0;
  longint unsigned stores_accepted = 0;
  longint unsigned loads_answered = 0;
  longint unsigned load_errors = 0;
  int unsigned     last_latency = 0;
  int unsigned     min_latency = 0;
  int unsigned     max_latency = 0;
  longint unsigned first_load_cycle = 0;
  longint unsigned first_store_cycle = 0;
  longint unsigned first_ctrl_cycle = 0;
  longint unsigned ctrl_accepted_at = 0;
  int unsigned     last_ctrl_latency = 0;
  int unsigned     max_fence_latency = 0;
  longint unsigned same_cycle_pairs = 0;
  longint unsigned same_cycle_overlaps = 0;
  longint unsigned store_stall_cycles = 0;
  load_record_t    load_log[$];
  store_record_t   store_log[$];

  initial begin
    ld_req_valid_o = 1'b0;
    ld_req_o = '0;
    st_req_valid_o = 1'b0;
    st_req_o = '0;
    ctrl_req_valid_o = 1'b0;
    ctrl_req_o = '0;
    abort_ready_o = 1'b0;
    irq_o = 1'b0;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumIds; id++) begin
      outstanding[id] = 1'b0;
      accepted_at[id] = 0;
    end
    void'($value$plusargs("irq_permille=%d", irq_permille));
    tx_trace = $test$plusargs("tx_trace");
  end

  // program interface
  // With in_order set, the access waits until every access queued before it has been accepted.
  function automatic void load(dw_t dw, logic [7:0] be = 8'hff, int unsigned gap = 0,
                               longint unsigned after_loads = 0, longint unsigned after_stores = 0,
                               bit in_order = 1'b0);
    program_order++;
    if (tx_closed(program_txn)) return;
    load_queue.push_back('{dw: dw, be: be, gap: gap, epoch: ctrl_enqueued, after_loads: after_loads,
                           after_stores: after_stores, txn: program_txn, order: program_order,
                           in_order: in_order});
  endfunction

  function automatic void store(dw_t dw, logic [7:0] be = 8'hff, int unsigned gap = 0,
                                longint unsigned after_loads = 0, longint unsigned after_stores = 0,
                                bit in_order = 1'b0);
    program_order++;
    if (tx_closed(program_txn)) return;
    store_queue.push_back('{dw: dw, be: be, gap: gap, epoch: ctrl_enqueued, after_loads: after_loads,
                            after_stores: after_stores, txn: program_txn, order: program_order,
                            in_order: in_order});
  endfunction

  // A transaction ended by an abort or a reset takes no further request.
  function automatic bit tx_closed(int unsigned txn);
    if (txn == 0) return 1'b0;
    if (reset_closed.exists(txn)) return 1'b1;
    if (!tb_model_pkg::tx_log.exists(txn)) return 1'b0;
    return tb_model_pkg::tx_log[txn].outcome == TxAborted || tb_model_pkg::tx_log[txn].outcome == TxLostAtReset;
  endfunction

  function automatic bit tx_done(int unsigned txn);
    if (reset_closed.exists(txn)) return 1'b1;
    if (!tb_model_pkg::tx_log.exists(txn)) return 1'b0;
    if (tb_model_pkg::tx_log[txn].outcome == TxRunning) return 1'b0;
    return !(tb_model_pkg::tx_id == txn && tb_model_pkg::tx_state == CoreAborted);
  endfunction

  // irq_i follows level from the next clock edge on, until release_irq
  function automatic void set_irq(bit level);
    irq_forced = 1'b1;
    irq_level = level;
  endfunction

  function automatic void release_irq();
    irq_forced = 1'b0;
  endfunction

  function automatic void tx_commit();
    control(CtrlCommit);
  endfunction

  function automatic void tx_abort(logic [7:0] code = 8'h00);
    control(CtrlAbort, code);
  endfunction

  function automatic bit released(access_t access);
    if (access.in_order) begin
      if (load_queue.size() != 0 && load_queue[0].order < access.order) return 1'b0;
      if (store_queue.size() != 0 && store_queue[0].order < access.order) return 1'b0;
      if (load_presented && load_presented_order < access.order) return 1'b0;
      if (store_presented && store_presented_order < access.order) return 1'b0;
    end
    return access.epoch == ctrl_done && loads_accepted >= access.after_loads &&
           stores_accepted >= access.after_stores;
  endfunction

  // BEGIN, COMMIT and ABORT also keep the program's own view of the depth
  function automatic void control(adl_ctrl_op_e op, logic [7:0] code = 8'h00);
    int unsigned txn;
    txn = program_txn;
    case (op)
      CtrlBegin: begin
        if (program_depth == 0) begin
          program_txn = next_txn;
          next_txn++;
          txn = program_txn;
          program_depth = 1;
        end else if (program_depth >= MaxDepth) begin
          program_depth = 0;
          program_txn = 0;
        end else begin
          program_depth++;
        end
      end
      CtrlCommit: begin
        if (program_depth != 0) program_depth--;
        if (program_depth == 0) program_txn = 0;
      end
      CtrlAbort: begin
        program_depth = 0;
        program_txn = 0;
      end
      default: ;
    endcase
    if (tx_closed(txn)) return;
    ctrl_queue.push_back('{op: op, code: code, txn: txn, number: ctrl_enqueued});
    ctrl_enqueued++;
  endfunction

  function automatic int unsigned tx_begin();
    control(CtrlBegin);
    return program_txn;
  endfunction

  // Remove what the program still holds of an ended transaction. Later accesses count one
  // control op less before them for each op removed.
  function automatic void purge(int unsigned txn);
    int unsigned number;
    for (int i = load_queue.size() - 1; i >= 0; i--) if (load_queue[i].txn == txn) load_queue.delete(i);
    for (int i = store_queue.size() - 1; i >= 0; i--) if (store_queue[i].txn == txn) store_queue.delete(i);
    for (int i = ctrl_queue.size() - 1; i >= 0; i--) begin
      if (ctrl_queue[i].txn != txn) continue;
      number = ctrl_queue[i].number;
      ctrl_queue.delete(i);
      foreach (load_queue[j]) if (load_queue[j].epoch > number) load_queue[j].epoch--;
      foreach (store_queue[j]) if (store_queue[j].epoch > number) store_queue[j].epoch--;
      foreach (ctrl_queue[j]) if (ctrl_queue[j].number > number) ctrl_queue[j].number--;
      ctrl_enqueued--;
    end
  endfunction

  function automatic int unsigned outstanding_count();
    int unsigned count;
    count = 0;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumIds; id++) if (outstanding[id]) count++;
    return count;
  endfunction

  function automatic bit all_accepted();
    return load_queue.size() == 0 && store_queue.size() == 0 && ctrl_queue.size() == 0 &&
           !load_presented && !store_presented && !ctrl_presented && !ctrl_waiting;
  endfunction

  function automatic bit idle();
    return all_accepted() && outstanding_count() == 0 && tb_model_pkg::tx_state != CoreAborted;
  endfunction

  function automatic bit quiet();
    return !load_presented && !store_presented && !ctrl_presented && !ctrl_waiting;
  endfunction

  function automatic longint unsigned oldest_load_age();
    longint unsigned age;
    age = 0;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumIds; id++) begin
      if (outstanding[id] && cycle - accepted_at[id] > age) age = cycle - accepted_at[id];
    end
    return age;
  endfunction

  // A reset of the block drops every accepted request but not what is being presented, except
  // requests of a transaction, which the reset has ended.
  function automatic void reset_state();
    /*verilator unroll_disable*/
    for (int id = 0; id < NumIds; id++) outstanding[id] = 1'b0;
    if (ctrl_waiting) begin
      ctrl_waiting = 1'b0;
      ctrl_done++;
      if (ctrl_current.txn != 0) reset_closed[ctrl_current.txn] = 1'b1;
    end
    if (ctrl_presented && ctrl_current.txn != 0) reset_closed[ctrl_current.txn] = 1'b1;
    withdraw_load = load_presented && tx_closed(load_presented_txn);
    withdraw_store = store_presented && tx_closed(store_presented_txn);
    withdraw_ctrl = ctrl_presented && tx_closed(ctrl_current.txn);
    foreach (tb_model_pkg::tx_log[txn]) if (tb_model_pkg::tx_log[txn].outcome == TxLostAtReset) purge(txn);
    foreach (reset_closed[txn]) purge(txn);
    if (withdraw_load) load_presented = 1'b0;
    if (withdraw_store) store_presented = 1'b0;
    if (withdraw_ctrl) begin
      ctrl_presented = 1'b0;
      ctrl_done++;
    end
    abort_was_valid = 1'b0;
    abort_wait_armed = 1'b0;
    early_ready = 1'b0;
  endfunction

  function automatic int pick_id();
    int start;
    int id;
    start = int'(urange(0, NumIds - 1));
    /*verilator unroll_disable*/
    for (int step = 0; step < NumIds; step++) begin
      id = (start + step) % NumIds;
      if (!outstanding[id]) return id;
    end
    return -1;
  endfunction

  function automatic void expect_response(adl_ctrl_status_e status, int unsigned depth, adl_cause_e cause,
                                          logic [7:0] code);
    if (ctrl_rsp_i.status != status || 32'(ctrl_rsp_i.depth) != depth || ctrl_rsp_i.cause != cause ||
        ctrl_rsp_i.code != code) begin
      fail($sformatf({"%s accepted in cycle %0d (%s, depth %0d) answered %s depth %0d cause %s code %0d,",
                      " expected %s depth %0d cause %s code %0d"}, ctrl_current.op.name(), ctrl_accepted_at,
                     ctrl_state.name(), ctrl_depth, ctrl_rsp_i.status.name(), ctrl_rsp_i.depth,
                     ctrl_rsp_i.cause.name(), ctrl_rsp_i.code, status.name(), depth, cause.name(), code));
    end
  endfunction

  function automatic bit async_cause(adl_cause_e cause);
    return cause == CauseConflict || cause == CauseCapacity || cause == CauseNontxConflict || cause == CauseInterrupt;
  endfunction

  function automatic void trace_end(string how);
    if (tx_trace) info($sformatf("transaction %0d %s", tb_model_pkg::tx_id, how));
  endfunction

  // expected responses follow the state table of the transactional interface
  function automatic void check_ctrl_response();
    int unsigned depth;
    int unsigned txn;
    depth = tb_model_pkg::tx_depth;
    if (ctrl_current.op == CtrlFence) begin
      // the interface gives the fence response as outside transactions (depth 0) and the depth
      // field as the depth after the operation, so both readings are taken
      if (ctrl_rsp_i.depth != '0 && 32'(ctrl_rsp_i.depth) != depth) expect_response(StatusOk, 0, CauseNone, '0);
      else expect_response(StatusOk, 32'(ctrl_rsp_i.depth), CauseNone, '0);
      if (tb_model_pkg::tx_state == CoreActive) begin
        if (ctrl_rsp_i.depth == '0) fences_in_tx_depth_zero++;
        else fences_in_tx_depth_kept++;
      end
      return;
    end
    case (tb_model_pkg::tx_state)
      CoreIdle: begin
        if (ctrl_current.op != CtrlBegin) begin
          expect_response(StatusError, 0, CauseNone, '0);
          return;
        end
        expect_response(StatusOk, 1, CauseNone, '0);
        txn = ctrl_current.txn;
        if (txn == 0 || tb_model_pkg::tx_log.exists(txn)) begin
          txn = next_txn;
          next_txn++;
        end
        tb_model_pkg::tx_start(txn, ctrl_seq);
        tb_model_pkg::tx_irq_any = irq_last_high >= ctrl_accepted_at;
        // the transaction is ACTIVE from this response cycle, so a registered irq_i of the cycle
        // before or of this cycle must abort it
        if (tb_model_pkg::tx_irq_any && irq_last_high + 1 >= cycle) begin
          tb_model_pkg::tx_must_abort = $sformatf("irq_i high in cycle %0d", irq_last_high);
        end
        if (tx_trace) info($sformatf("transaction %0d begins", txn));
      end
      CoreActive: begin
        if (ctrl_rsp_i.status == StatusAborted && async_cause(ctrl_rsp_i.cause)) begin
          expect_response(StatusAborted, 0, ctrl_rsp_i.cause, '0);
          trace_end($sformatf("answered %s to %s, abort report expected", ctrl_rsp_i.cause.name(),
                              ctrl_current.op.name()));
          txn = tb_model_pkg::tx_id;
          async_aborts++;
          tb_model_pkg::tx_enter_aborted(ctrl_rsp_i.cause, 1'b0);
          purge(txn);
          return;
        end
        case (ctrl_current.op)
          CtrlBegin: begin
            if (depth < MaxDepth) begin
              expect_response(StatusOk, depth + 1, CauseNone, '0);
              tb_model_pkg::tx_nest(depth + 1);
            end else begin
              expect_response(StatusAborted, 0, CauseNesting, '0);
              trace_end("aborted by nesting");
              txn = tb_model_pkg::tx_id;
              tb_model_pkg::tx_end_aborted(CauseNesting, '0);
              purge(txn);
            end
          end
          CtrlCommit: begin
            if (depth > 1) begin
              expect_response(StatusOk, depth - 1, CauseNone, '0);
              tb_model_pkg::tx_nest(depth - 1);
            end else begin
              expect_response(StatusOk, 0, CauseNone, '0);
              if (irq_in_commit_wait != 0 && cycle >= irq_in_commit_wait + 4) begin
                fail($sformatf({"transaction %0d committed although irq_i was high in cycle %0d while its outermost",
                                " COMMIT waited (accepted in cycle %0d, StatusOk in cycle %0d, first commit cycle",
                                " %0d)"}, tb_model_pkg::tx_id, irq_in_commit_wait, ctrl_accepted_at, cycle, cycle - 2));
              end
              last_commit_latency = int'(cycle - ctrl_accepted_at);
              if (last_commit_latency > max_commit_latency) max_commit_latency = last_commit_latency;
              trace_end("commits");
              tb_model_pkg::tx_end_committed();
            end
          end
          default: begin
            expect_response(StatusAborted, 0, CauseExplicit, ctrl_current.code);
            trace_end("aborted explicitly");
            txn = tb_model_pkg::tx_id;
            tb_model_pkg::tx_end_aborted(CauseExplicit, ctrl_current.code);
            purge(txn);
          end
        endcase
      end
      default: begin
        // ABORTED answers with the pending cause; an op taken in ACTIVE before the abort may still
        // see ACTIVE, unless it would end the transaction a second time
        if (ctrl_rsp_i.status == StatusAborted || ctrl_state != CoreActive ||
            (tb_model_pkg::tx_abort_seen != 0 && ctrl_accepted_at >= tb_model_pkg::tx_abort_seen)) begin
          expect_response(StatusAborted, 0, tb_model_pkg::tx_cause, '0);
        end else if (ctrl_current.op == CtrlBegin && ctrl_depth < MaxDepth) begin
          expect_response(StatusOk, ctrl_depth + 1, CauseNone, '0);
        end else if (ctrl_current.op == CtrlCommit && ctrl_depth > 1) begin
          expect_response(StatusOk, ctrl_depth - 1, CauseNone, '0);
        end else begin
          expect_response(StatusAborted, 0, tb_model_pkg::tx_cause, '0);
        end
      end
    endcase
  endfunction

  // abort report: cause, stability, one per transaction
  function automatic void take_abort();
    int unsigned txn;
    if (!abort_valid_i) begin
      if (abort_was_valid) fail("abort_valid_o fell before the report was accepted");
      return;
    end
    if (!abort_was_valid) begin
      abort_held = abort_i;
      txn = tb_model_pkg::tx_id;
      case (tb_model_pkg::tx_state)
        CoreIdle: fail($sformatf("abort report (cause %s) with no transaction running", abort_i.cause.name()));
        CoreActive: begin
          if (!async_cause(abort_i.cause)) fail($sformatf("abort report with cause %s", abort_i.cause.name()));
          tb_model_pkg::check_cause(abort_i.cause, cycle);
          trace_end($sformatf("aborted, report %s", abort_i.cause.name()));
          async_aborts++;
          tb_model_pkg::tx_enter_aborted(abort_i.cause, 1'b1);
          purge(txn);
        end
        default: begin
          if (tb_model_pkg::tx_abort_seen != 0) fail("second abort report for one transaction");
          if (abort_i.cause != tb_model_pkg::tx_cause) begin
            fail($sformatf("abort report with cause %s after a control response gave %s", abort_i.cause.name(),
                           tb_model_pkg::tx_cause.name()));
          end
          tb_model_pkg::check_cause(abort_i.cause, cycle);
          tb_model_pkg::tx_abort_seen = cycle;
          tb_model_pkg::tx_log[txn].report_rise = cycle;
        end
      endcase
    end else if (abort_i != abort_held) begin
      fail("abort report payload changed while valid");
    end
    if (abort_ready_o) begin
      if (!quiet()) fail("testbench accepted an abort report with a request of the transaction still open");
      tb_model_pkg::tx_log[tb_model_pkg::tx_id].ended = cycle;
      if (tb_model_pkg::tx_abort_seen == cycle) reports_taken_at_rise++;
      else reports_taken_later++;
      tb_model_pkg::tx_clear();
      abort_was_valid = 1'b0;
      abort_wait_armed = 1'b0;
      last_abort_accepted = cycle;
      abort_taken_now = 1'b1;
      progress++;
    end else begin
      abort_was_valid = 1'b1;
    end
  endfunction

  // the report is taken once the aborted transaction has nothing left at the port
  function automatic bit abort_ready_next(bit accept_abort);
    if (tb_model_pkg::tx_state != CoreAborted || tb_model_pkg::tx_abort_seen == 0 || !quiet()) return 1'b0;
    if (!abort_wait_armed) begin
      abort_wait_armed = 1'b1;
      abort_wait = urange(abort_delay_min, abort_delay_max);
    end
    if (abort_wait != 0) begin
      abort_wait--;
      return 1'b0;
    end
    return accept_abort;
  endfunction

  // waits until the transaction has ended and its abort report, if any, was accepted
  task automatic wait_tx(int unsigned txn, output tx_record_t record);
    while (!tx_done(txn)) @(posedge clk_i);
    if (tb_model_pkg::tx_log.exists(txn)) begin
      record = tb_model_pkg::tx_log[txn];
    end else begin
      record = '{id: txn, outcome: TxLostAtReset, cause: CauseNone, code: '0, reported: 1'b0, report_rise: 0,
                 begun: 0, ended: cycle, loads: 0, stores: 0, max_depth: 0};
    end
  endtask

  function automatic void dump();
    info($sformatf("core: control ops queued %0d, done %0d of %0d, transaction %0d %s depth %0d, program transaction %0d depth %0d",
                   ctrl_queue.size(), ctrl_done, ctrl_enqueued, tb_model_pkg::tx_id, tb_model_pkg::tx_state.name(),
                   tb_model_pkg::tx_depth, program_txn, program_depth));
    if (load_queue.size() != 0) info($sformatf("core: next load epoch %0d order %0d transaction %0d gap %0d",
                                               load_queue[0].epoch, load_queue[0].order, load_queue[0].txn,
                                               load_queue[0].gap));
    if (store_queue.size() != 0) info($sformatf("core: next store epoch %0d order %0d transaction %0d gap %0d",
                                                store_queue[0].epoch, store_queue[0].order, store_queue[0].txn,
                                                store_queue[0].gap));
    if (ctrl_queue.size() != 0) info($sformatf("core: next control op %s transaction %0d", ctrl_queue[0].op.name(),
                                               ctrl_queue[0].txn));
  endfunction

  function automatic void summary();
    string causes;
    causes = "";
    for (int c = 1; c < NumCauses; c++) begin
      causes = {causes, $sformatf(" %s %0d", adl_cause_e'(c), tb_model_pkg::tx_aborts[c])};
    end
    info($sformatf("transactions: begun %0d committed %0d (seen early %0d), aborted:%s", tb_model_pkg::tx_begun,
                   tb_model_pkg::tx_commits, tb_model_pkg::tx_commits_seen_early, causes));
    info($sformatf({"transactions: reads checked at commit %0d, conflicting snoops checked %0d (abort report max %0d,",
                    " SNP_RSP max %0d), snoops while an outermost commit waited %0d, irq_i while one waited %0d"},
                   tb_model_pkg::tx_loads_checked, tb_model_pkg::conflicts_checked, tb_model_pkg::conflict_abort_max,
                   tb_model_pkg::conflict_rsp_max, tb_model_pkg::snoops_in_commit, irq_commit_waits));
    info($sformatf("transactions: abort reports taken in their first cycle %0d, later %0d; fences in a transaction answered depth 0 %0d, current depth %0d",
                   reports_taken_at_rise, reports_taken_later, fences_in_tx_depth_zero, fences_in_tx_depth_kept));
  endfunction

  always @(posedge clk_i) begin
    int id;
    longint unsigned seq;
    logic [DwBits-1:0] data;
    bit toggle_irq;
    bit accept_abort;
    bit stored_now;
    bit hold;
    if (rst_ni) begin
      // requests of a transaction that a reset ended are withdrawn before anything is taken
      if (withdraw_load || withdraw_store || withdraw_ctrl) begin
        if (ld_req_ready_i || st_req_ready_i || ctrl_req_ready_i) fail("a ready is high in the first cycle after reset");
        if (withdraw_load) ld_req_valid_o <= 1'b0;
        if (withdraw_store) st_req_valid_o <= 1'b0;
        if (withdraw_ctrl) ctrl_req_valid_o <= 1'b0;
      end

      // handshakes, store ahead of a load in the same cycle
      stored_now = st_req_valid_o && st_req_ready_i && !withdraw_store;
      if (st_req_valid_o && !st_req_ready_i) store_stall_cycles++;
      if (stored_now) begin
        seq = tb_model_pkg::take_seq();
        tb_model_pkg::dut_store(seq, st_req_o.addr, st_req_o.be, st_req_o.data);
        store_log.push_back('{dw: st_req_o.addr, be: st_req_o.be, data: st_req_o.data, accepted: cycle});
        if (first_store_cycle == 0) first_store_cycle = cycle;
        stores_accepted++;
        store_presented = 1'b0;
        st_req_valid_o <= 1'b0;
        progress++;
      end
      if (ld_req_valid_o && ld_req_ready_i && !withdraw_load) begin
        seq = tb_model_pkg::take_seq();
        id = int'(ld_req_o.id);
        tb_model_pkg::dut_load_accept(id, seq, ld_req_o.addr, ld_req_o.be);
        outstanding[id] = 1'b1;
        accepted_at[id] = cycle;
        if (stored_now && st_req_o.addr == ld_req_o.addr) begin
          same_cycle_pairs++;
          if ((st_req_o.be & ld_req_o.be) != '0) same_cycle_overlaps++;
        end
        if (first_load_cycle == 0) first_load_cycle = cycle;
        loads_accepted++;
        load_presented = 1'b0;
        ld_req_valid_o <= 1'b0;
        progress++;
      end
      if (ctrl_req_valid_o && ctrl_req_ready_i && !withdraw_ctrl) begin
        ctrl_seq = tb_model_pkg::take_seq();
        ctrl_accepted_at = cycle;
        ctrl_state = tb_model_pkg::tx_state;
        ctrl_depth = tb_model_pkg::tx_depth;
        if (ctrl_current.op == CtrlCommit && ctrl_state == CoreActive && ctrl_depth == 1) begin
          tb_model_pkg::tx_commit_waiting = 1'b1;
          tb_model_pkg::tx_commit_accepted = cycle;
          irq_in_commit_wait = 0;
        end
        if (first_ctrl_cycle == 0) first_ctrl_cycle = cycle;
        ctrl_presented = 1'b0;
        ctrl_waiting = 1'b1;
        ctrl_req_valid_o <= 1'b0;
      end

      withdraw_load = 1'b0;
      withdraw_store = 1'b0;
      withdraw_ctrl = 1'b0;
      if ((load_queue.size() != 0 && load_queue[0].epoch < ctrl_done) ||
          (store_queue.size() != 0 && store_queue[0].epoch < ctrl_done)) begin
        dump();
        fail("core BFM answered a control op ahead of an older access");
      end
      if (ctrl_done + ctrl_queue.size() + int'(ctrl_presented) + int'(ctrl_waiting) != ctrl_enqueued) begin
        fail($sformatf("core BFM lost count of its control ops (done %0d queued %0d presented %0d waiting %0d of %0d)",
                       ctrl_done, ctrl_queue.size(), ctrl_presented, ctrl_waiting, ctrl_enqueued));
      end

      // abort report first, so a StatusAborted response in the same cycle finds the pending cause
      abort_taken_now = 1'b0;
      take_abort();

      // responses
      if (ld_rsp_valid_i) begin
        id = int'(ld_rsp_i.id);
        if (!outstanding[id]) fail($sformatf("load response for id %0d, which is not outstanding", id));
        last_latency = int'(cycle - accepted_at[id]);
        if (loads_answered == 0 || last_latency < min_latency) min_latency = last_latency;
        if (last_latency > max_latency) max_latency = last_latency;
        load_log.push_back('{id: id, dw: tb_model_pkg::loads[id].dw, be: tb_model_pkg::loads[id].be,
                             accepted: accepted_at[id], answered: cycle, error: ld_rsp_i.error,
                             data: ld_rsp_i.data});
        tb_model_pkg::dut_load_response(id, ld_rsp_i.data, ld_rsp_i.error);
        if (ld_rsp_i.error) load_errors++;
        outstanding[id] = 1'b0;
        loads_answered++;
        progress++;
      end
      if (ctrl_rsp_valid_i) begin
        if (!ctrl_waiting) fail("control response without an accepted control op");
        last_ctrl_latency = int'(cycle - ctrl_accepted_at);
        check_ctrl_response();
        if (ctrl_current.op == CtrlFence) begin
          tb_model_pkg::dut_fence(ctrl_seq);
          if (last_ctrl_latency > max_fence_latency) max_fence_latency = last_ctrl_latency;
        end
        ctrl_waiting = 1'b0;
        ctrl_done++;
        progress++;
      end
      if (tb_model_pkg::tx_state == CoreAborted && tb_model_pkg::tx_abort_seen == 0 &&
          cycle > tb_model_pkg::tx_report_due) begin
        fail($sformatf("a control op was answered %s, but no abort report followed within 8 cycles",
                       tb_model_pkg::tx_cause.name()));
      end

      // irq_i in ACTIVE must end the transaction in an abort
      if (irq_o) begin
        irq_last_high = cycle;
        if (tb_model_pkg::tx_state == CoreActive && cycle >= tb_model_pkg::tx_active_since) begin
          tb_model_pkg::tx_irq_any = 1'b1;
          if (!tb_model_pkg::tx_commit_waiting &&
              tb_model_pkg::tx_must_abort == "") begin
            tb_model_pkg::tx_must_abort = $sformatf("irq_i high in cycle %0d", cycle);
          end

          // irq_i of cycle t is registered and aborts a transaction still in ACTIVE in t+1. The first
          // commit cycle is two cycles before StatusOk, so a commit waiting at t may answer StatusOk
          // only up to cycle t+3, the same bound as for a conflicting snoop.
          if (tb_model_pkg::tx_commit_waiting && irq_in_commit_wait == 0) begin
            irq_in_commit_wait = cycle;
            irq_commit_waits++;
          end
        end
      end
      tb_model_pkg::check_conflicts();
      // the BEGIN response already reports depth 1, so its cycle is in ACTIVE
      if (tb_model_pkg::tx_state == CoreActive) tx_cycles++;
      if (tb_model_pkg::tx_state == CoreAborted || abort_taken_now) aborted_cycles++;

      // nothing new is presented while an abort report waits, or while ready is raised early
      hold = tb_model_pkg::tx_state == CoreAborted;
      early_ready = 1'b0;
      if (!hold && abort_ready_early_permille != 0 && tb_model_pkg::tx_state == CoreActive && quiet() &&
          chance(abort_ready_early_permille)) begin
        early_ready = 1'b1;
        hold = 1'b1;
      end

      // next store
      if (!hold && !store_presented && store_queue.size() != 0 && released(store_queue[0])) begin
        if (store_queue[0].gap != 0) begin
          store_queue[0].gap--;
        end else begin
          st_req_o.addr <= store_queue[0].dw;
          st_req_o.be <= store_queue[0].be;
          data = tb_model_pkg::fresh_dw(store_queue[0].dw, store_queue[0].be);
          st_req_o.data <= data;
          st_req_valid_o <= 1'b1;
          store_presented = 1'b1;
          store_presented_txn = store_queue[0].txn;
          store_presented_order = store_queue[0].order;
          void'(store_queue.pop_front());
        end
      end

      // next load
      if (!hold && !load_presented && load_queue.size() != 0 && released(load_queue[0])) begin
        if (load_queue[0].gap != 0) begin
          load_queue[0].gap--;
        end else begin
          id = pick_id();
          if (id >= 0) begin
            ld_req_o.id <= LoadIdWidth'(id);
            ld_req_o.addr <= load_queue[0].dw;
            ld_req_o.be <= load_queue[0].be;
            ld_req_valid_o <= 1'b1;
            load_presented = 1'b1;
            load_presented_txn = load_queue[0].txn;
            load_presented_order = load_queue[0].order;
            void'(load_queue.pop_front());
          end
        end
      end

      // control op once everything older is accepted
      if (!hold && !ctrl_presented && !ctrl_waiting && ctrl_queue.size() != 0 && !load_presented &&
          !store_presented && (load_queue.size() == 0 || load_queue[0].epoch > ctrl_done) &&
          (store_queue.size() == 0 || store_queue[0].epoch > ctrl_done)) begin
        ctrl_current = ctrl_queue.pop_front();
        ctrl_req_o.op <= ctrl_current.op;
        ctrl_req_o.code <= ctrl_current.code;
        ctrl_req_valid_o <= 1'b1;
        ctrl_presented = 1'b1;
      end

      // drawn every cycle, so the random stream of a test does not depend on its aborts
      accept_abort = chance(abort_ready_permille);
      abort_ready_o <= early_ready || abort_ready_next(accept_abort);

      // interrupts: random toggles, or pulses of a few cycles
      toggle_irq = irq_permille != 0 && chance(irq_permille);
      if (irq_forced) begin
        irq_o <= irq_level;
      end else if (irq_pulse_left != 0) begin
        irq_pulse_left--;
        if (irq_pulse_left == 0) irq_o <= 1'b0;
      end else if (irq_pulse_permille != 0 && chance(irq_pulse_permille)) begin
        irq_o <= 1'b1;
        irq_pulse_left = urange(1, irq_pulse_max);
      end else if (toggle_irq) begin
        irq_o <= ~irq_o;
      end else if (irq_permille == 0 && irq_pulse_permille == 0) begin
        irq_o <= 1'b0;
      end
    end
  end

endmodule
