// port events for the directed tests
typedef struct {
  adl_ctrl_op_e    op;
  logic [7:0]      code;
  longint unsigned accepted;
  longint unsigned answered;
  bit              done;
  adl_ctrl_rsp_t   rsp;
} seen_ctrl_t;

typedef struct {
  adl_cause_e      cause;
  longint unsigned raised;
  longint unsigned accepted;
  bit              done;
} seen_abort_t;

typedef struct {
  adl_req_op_e     op;
  int unsigned     id;
  line_t           line;
  longint unsigned at;
} seen_req_t;

typedef struct {
  int unsigned     id;
  line_t           line;
  longint unsigned at;
} seen_ack_t;

typedef struct {
  adl_snp_op_e     op;
  bit              req_tx;
  line_t           line;
  longint unsigned at;
  bit              answered;
  adl_mesi_e       state;
  bit              data;
  longint unsigned answered_at;
} seen_snoop_t;

typedef struct {
  line_t           line;
  adl_mesi_e       state;
  bit              error;
  longint unsigned at;
} seen_fill_t;

typedef struct {
  logic [ApbDataWidth-1:0] status;
  logic [ApbDataWidth-1:0] last_abort;
  logic [ApbDataWidth-1:0] last_line;
  logic [ApbDataWidth-1:0] last_line_high;
  logic [ApbDataWidth-1:0] aborts[NumCauses];
  logic [ApbDataWidth-1:0] commits;
  logic [ApbDataWidth-1:0] fill_error;
  logic [ApbDataWidth-1:0] store_drops;
} tx_registers_t;

seen_ctrl_t  seen_ctrl[$];
seen_abort_t seen_aborts[$];
seen_req_t   seen_reqs[$];
seen_ack_t   seen_acks[$];
seen_snoop_t seen_snoops[$];
seen_fill_t  seen_fills[$];
line_t       seen_wb_line[int];
line_t       seen_mshr_line[int];
int          seen_snoop_open[int];
bit          seen_abort_open = 1'b0;
bit          seen_irq_last = 1'b0;
longint unsigned seen_irq_rise = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    seen_abort_open = 1'b0;
    seen_snoop_open.delete();
  end else begin
    if (ctrl_req_valid && ctrl_req_ready) begin
      seen_ctrl.push_back('{op: ctrl_req.op, code: ctrl_req.code, accepted: cycle, answered: 0, done: 1'b0,
                            rsp: '0});
    end
    if (ctrl_rsp_valid && seen_ctrl.size() != 0 && !seen_ctrl[$].done) begin
      seen_ctrl[$].done = 1'b1;
      seen_ctrl[$].answered = cycle;
      seen_ctrl[$].rsp = ctrl_rsp;
    end

    // abort report
    if (abort_valid) begin
      if (!seen_abort_open) begin
        seen_aborts.push_back('{cause: abort_status.cause, raised: cycle, accepted: 0, done: 1'b0});
        seen_abort_open = 1'b1;
      end else if (abort_status.cause != seen_aborts[$].cause) begin
        fail($sformatf("abort report changed its cause from %s to %s while valid", seen_aborts[$].cause.name(),
                       abort_status.cause.name()));
      end
      if (abort_ready) begin
        seen_aborts[$].accepted = cycle;
        seen_aborts[$].done = 1'b1;
        seen_abort_open = 1'b0;
      end
    end else if (seen_abort_open) begin
      fail("abort_valid_o fell before the report was accepted");
    end

    if (req_valid) begin
      seen_reqs.push_back('{op: req.op, id: 32'(req.id), line: req.addr, at: cycle});
      if (req.op == ReqWrBack || req.op == ReqWrClean) seen_wb_line[int'(req.id)] = req.addr;
      else seen_mshr_line[int'(req.id)] = req.addr;
    end
    if (ack_valid) begin
      seen_acks.push_back('{id: 32'(ack.id), line: seen_wb_line.exists(int'(ack.id)) ? seen_wb_line[int'(ack.id)] : '0,
                            at: cycle});
    end
    if (fill_valid) begin
      seen_fills.push_back('{line: seen_mshr_line.exists(int'(fill.id)) ? seen_mshr_line[int'(fill.id)] : '0,
                             state: fill.state, error: fill.error, at: cycle});
    end
    if (rsp_valid && rsp.op == RspSnoop && seen_snoop_open.exists(int'(rsp.id))) begin
      seen_snoops[seen_snoop_open[int'(rsp.id)]].answered = 1'b1;
      seen_snoops[seen_snoop_open[int'(rsp.id)]].state = rsp.state;
      seen_snoops[seen_snoop_open[int'(rsp.id)]].data = rsp.data;
      seen_snoops[seen_snoop_open[int'(rsp.id)]].answered_at = cycle;
      seen_snoop_open.delete(int'(rsp.id));
    end
    if (snp_valid) begin
      seen_snoop_open[int'(snp.id)] = seen_snoops.size();
      seen_snoops.push_back('{op: snp.op, req_tx: snp.req_tx, line: snp.addr, at: cycle, answered: 1'b0,
                              state: MesiI, data: 1'b0, answered_at: 0});
    end
    if (irq && !seen_irq_last) seen_irq_rise = cycle;
    seen_irq_last = irq;
  end
end

// common setup, no random credit delays or peer evictions
task automatic tx_start();
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  u_core.abort_ready_permille = 1000;
  apply_reset(4);
  wait_block_ready();
endtask

// knobs change between edges, so every model sees them from the next edge
task automatic next_cycle();
  @(posedge clk);
  #1;
endtask

task automatic idle_cycles(int unsigned count);
  repeat (count) next_cycle();
endtask

task automatic drive_irq(bit level);
  u_core.set_irq(level);
endtask

task automatic hold_abort_report(bit hold);
  u_core.abort_ready_permille = hold ? 0 : 1000;
endtask

// transaction registers
task automatic read_tx_registers(output tx_registers_t values);
  logic [ApbAddrWidth-1:0] offsets[13];
  logic [ApbDataWidth-1:0] words[13];
  offsets = '{CsrStatus, CsrLastAbort, CsrLastAbortLine, CsrLastAbortLineHi, 12'h020, 12'h024, 12'h028, 12'h02c,
              12'h030, 12'h034, CsrCommits, CsrFillError, 12'h050};
  /*verilator unroll_disable*/
  for (int i = 0; i < 13; i++) read_register(offsets[i], words[i]);
  values.status = words[0];
  values.last_abort = words[1];
  values.last_line = words[2];
  values.last_line_high = words[3];
  values.aborts[0] = '0;
  /*verilator unroll_disable*/
  for (int cause = 1; cause < NumCauses; cause++) values.aborts[cause] = words[3+cause];
  values.commits = words[10];
  values.fill_error = words[11];
  values.store_drops = words[12];
endtask

// A transaction ended by its abort report takes no further request, so the program leaves it
// as the core's abort handler would. The ABORT is dropped at enqueue and never presented.
task automatic leave_aborted();
  if (u_core.program_depth != 0 && u_core.tx_closed(u_core.program_txn)) u_core.control(CtrlAbort);
endtask

// The agents and the home node are idle. A stall with the agents busy is caught by the
// testbench watchdog; this bound catches a home node that never goes idle.
task automatic settle_all();
  int unsigned waited;
  waited = 0;
  do begin
    @(posedge clk);
    if (++waited > 20000) fail("the home node did not go idle within 20000 cycles");
  end while (agents_busy() || !u_home.idle());
  leave_aborted();
endtask

// line contents
function automatic line_data_t golden_line(line_t line);
  line_data_t data;
  /*verilator unroll_disable*/
  for (int b = 0; b < LineBytes; b++) data[8*b+:8] = tb_model_pkg::golden(line_address(line) + addr_t'(b));
  return data;
endfunction

// core stores to a line from store_log entry first on, over base
function automatic line_data_t with_stores(line_t line, line_data_t base, int first);
  line_data_t data;
  int unsigned offset;
  data = base;
  /*verilator unroll_disable*/
  for (int i = first; i < u_core.store_log.size(); i++) begin
    if (line_of_dw(u_core.store_log[i].dw) != line) continue;
    offset = 8 * 32'(u_core.store_log[i].dw[DwSelWidth-1:0]);
    /*verilator unroll_disable*/
    for (int lane = 0; lane < DwBytes; lane++) begin
      if (u_core.store_log[i].be[lane]) data[8*(offset+lane)+:8] = u_core.store_log[i].data[8*lane+:8];
    end
  end
  return data;
endfunction

function automatic void same_line(line_t line, line_data_t seen, line_data_t expected, string what);
  /*verilator unroll_disable*/
  for (int b = 0; b < LineBytes; b++) begin
    if (seen[8*b+:8] != expected[8*b+:8]) begin
      fail($sformatf("%s: line 0x%h byte %0d is %02h, expected %02h", what, line, b, seen[8*b+:8],
                     expected[8*b+:8]));
    end
  end
endfunction

// peer read through the home node
function automatic line_data_t peer_copy(int which, line_t line, output bit held);
  held = (which == 0) ? u_peer0.data.exists(line) : u_peer1.data.exists(line);
  if (!held) return '0;
  return (which == 0) ? u_peer0.data[line] : u_peer1.data[line];
endfunction

task automatic peer_sees(int which, line_t line, line_data_t expected, string what);
  line_data_t copy;
  bit held;
  if (which == 0) u_peer0.load(dw_at(line, 0));
  else u_peer1.load(dw_at(line, 0));
  settle_all();
  copy = peer_copy(which, line, held);
  if (!held) fail($sformatf("%s: peer %0d holds no copy after its load", what, which + 1));
  same_line(line, copy, expected, what);
endtask

function automatic int latest_load(dw_t dw, int from = 0);
  /*verilator unroll_disable*/
  for (int i = u_core.load_log.size() - 1; i >= from; i--) if (u_core.load_log[i].dw == dw) return i;
  return -1;
endfunction

// core reload of all eight doublewords
task automatic core_sees(line_t line, line_data_t expected, string what, output bit missed);
  int unsigned reads;
  int index;
  reads = u_home.reads_of(line);
  /*verilator unroll_disable*/
  for (int dw = 0; dw < 8; dw++) u_core.load(dw_at(line, dw));
  settle_all();
  missed = u_home.reads_of(line) != reads;
  /*verilator unroll_disable*/
  for (int dw = 0; dw < 8; dw++) begin
    index = latest_load(dw_at(line, dw));
    if (index < 0) fail($sformatf("%s: load of doubleword %0d not logged", what, dw));
    if (u_core.load_log[index].error) fail($sformatf("%s: load of line 0x%h answered with error", what, line));
    if (u_core.load_log[index].data != expected[64*dw+:64]) begin
      fail($sformatf("%s: core load of line 0x%h doubleword %0d returned %h, expected %h", what, line, dw,
                     u_core.load_log[index].data, expected[64*dw+:64]));
    end
  end
endtask

// lines held in E
task automatic make_exclusive(line_t lines[$], output line_data_t values[$]);
  int index;
  values.delete();
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.load(dw_at(lines[i], 0));
  settle_all();
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    index = -1;
    /*verilator unroll_disable*/
    for (int f = seen_fills.size() - 1; f >= 0 && index < 0; f--) if (seen_fills[f].line == lines[i]) index = f;
    if (index < 0 || seen_fills[index].state != MesiE) fail($sformatf("setup: line 0x%h was not granted E", lines[i]));
    values.push_back(u_home.l2_line(lines[i]));
  end
endtask

// lines held in M
task automatic make_dirty(line_t lines[$], output line_data_t values[$]);
  line_data_t prior[$];
  int first;
  values.delete();
  /*verilator unroll_disable*/
  foreach (lines[i]) prior.push_back(u_home.l2_line(lines[i]));
  first = u_core.store_log.size();
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    u_core.store(dw_at(lines[i], 1));
    u_core.store(dw_at(lines[i], 6), 8'h3c);
  end
  u_core.control(CtrlFence);
  settle_all();
  /*verilator unroll_disable*/
  foreach (lines[i]) values.push_back(with_stores(lines[i], prior[i], first));
endtask

// control responses
task automatic wait_ctrl_done(int count, string what);
  int waited;
  waited = 0;
  while (seen_ctrl.size() < count || !seen_ctrl[count-1].done) begin
    next_cycle();
    if (++waited > 4000) fail($sformatf("%s: control operation %0d not answered in 4000 cycles", what, count));
  end
endtask

function automatic void expect_ctrl(int index, adl_ctrl_op_e op, adl_ctrl_status_e status, int depth,
                                    adl_cause_e cause, logic [7:0] code, string what);
  adl_ctrl_rsp_t rsp;
  if (index >= seen_ctrl.size() || !seen_ctrl[index].done) fail($sformatf("%s: %s not answered", what, op.name()));
  if (seen_ctrl[index].op != op) fail($sformatf("%s: operation %0d was %s, expected %s", what, index,
                                                seen_ctrl[index].op.name(), op.name()));
  rsp = seen_ctrl[index].rsp;
  if (rsp.status != status || (depth >= 0 && 32'(rsp.depth) != depth) || rsp.cause != cause || rsp.code != code) begin
    fail($sformatf("%s: %s answered %s depth %0d cause %s code %02h, expected %s depth %0d cause %s code %02h",
                   what, op.name(), rsp.status.name(), rsp.depth, rsp.cause.name(), rsp.code, status.name(), depth,
                   cause.name(), code));
  end
endfunction

// abort reports raised from a cycle on
function automatic int aborts_since(longint unsigned from);
  int count;
  count = 0;
  /*verilator unroll_disable*/
  foreach (seen_aborts[i]) if (seen_aborts[i].raised >= from) count++;
  return count;
endfunction

function automatic int first_abort_since(longint unsigned from);
  /*verilator unroll_disable*/
  foreach (seen_aborts[i]) if (seen_aborts[i].raised >= from) return i;
  return -1;
endfunction

function automatic void expect_one_abort(longint unsigned from, adl_cause_e cause, string what);
  int index;
  index = first_abort_since(from);
  if (index < 0) fail($sformatf("%s: no abort report, expected %s", what, cause.name()));
  if (aborts_since(from) != 1) fail($sformatf("%s: %0d abort reports, expected one", what, aborts_since(from)));
  if (seen_aborts[index].cause != cause) begin
    fail($sformatf("%s: abort report with %s, expected %s", what, seen_aborts[index].cause.name(), cause.name()));
  end
endfunction

function automatic int fill_of(line_t line, longint unsigned from);
  /*verilator unroll_disable*/
  foreach (seen_fills[i]) if (seen_fills[i].line == line && seen_fills[i].at >= from) return i;
  return -1;
endfunction

function automatic int snoop_since(line_t line, longint unsigned from);
  /*verilator unroll_disable*/
  foreach (seen_snoops[i]) if (seen_snoops[i].line == line && seen_snoops[i].at >= from) return i;
  return -1;
endfunction

function automatic int count_reqs(line_t line, adl_req_op_e op, longint unsigned from);
  int count;
  count = 0;
  /*verilator unroll_disable*/
  foreach (seen_reqs[i]) if (seen_reqs[i].line == line && seen_reqs[i].op == op && seen_reqs[i].at >= from) count++;
  return count;
endfunction

function automatic longint unsigned first_req_at(line_t line, adl_req_op_e op, longint unsigned from);
  /*verilator unroll_disable*/
  foreach (seen_reqs[i]) if (seen_reqs[i].line == line && seen_reqs[i].op == op && seen_reqs[i].at >= from)
    return seen_reqs[i].at;
  return 0;
endfunction

function automatic void check_abort_bound(int snoop, int abort, string what);
  if (abort < 0 || snoop < 0) return;
  if (seen_aborts[abort].raised > seen_snoops[snoop].at + 4) begin
    fail($sformatf("%s: abort report rose %0d cycles after the conflicting snoop, bound 4", what,
                   seen_aborts[abort].raised - seen_snoops[snoop].at));
  end
endfunction

// home-node snoop held until fired
task automatic wait_snoop_queued(line_t line, string what);
  int waited;
  bit found;
  waited = 0;
  found = 1'b0;
  while (!found) begin
    /*verilator unroll_disable*/
    foreach (u_home.snoop_queue[i]) if (u_home.snoop_queue[i].line == line) found = 1'b1;
    if (!found) begin
      next_cycle();
      if (++waited > 400) fail($sformatf("%s: setup: the snoop of line 0x%h was never queued", what, line));
    end
  end
endtask

task automatic arm_probe(line_t line, bit inval, string what);
  u_home.hold_snoops = 1'b1;
  u_home.probe(line, inval);
  wait_snoop_queued(line, what);
endtask

task automatic fire_snoops();
  u_home.hold_snoops = 1'b0;
endtask

task automatic wait_snoop_answered(line_t line, longint unsigned from, string what);
  int waited;
  waited = 0;
  while (snoop_since(line, from) < 0 || !seen_snoops[snoop_since(line, from)].answered) begin
    next_cycle();
    if (++waited > 1000) fail($sformatf("%s: the snoop of line 0x%h was not answered", what, line));
  end
endtask

// plain store after the transaction
task automatic plain_store_visible(line_t line, string what);
  line_data_t expected;
  int first;
  first = u_core.store_log.size();
  u_core.store(dw_at(line, 3));
  u_core.control(CtrlFence);
  settle_all();
  expect_ctrl(seen_ctrl.size() - 1, CtrlFence, StatusOk, 0, CauseNone, 8'h00, what);
  peer_sees(1, line, golden_line(line), what);
  expected = with_stores(line, u_peer1.data[line], first);
  same_line(line, u_peer1.data[line], expected, what);
endtask

// STATUS outside a transaction
task automatic expect_idle_status(string what);
  logic [ApbDataWidth-1:0] value;
  read_register(12'h008, value);
  if (value != 0) fail($sformatf("%s: STATUS reads %08h outside a transaction", what, value));
endtask

// quiet ports, also with a held abort report
task automatic wait_fabric_quiet(string what);
  int waited;
  waited = 0;
  do begin
    next_cycle();
    if (++waited > 4000) fail($sformatf("%s: traffic did not settle in 4000 cycles", what));
  end while (u_core.outstanding_count() != 0 || !u_core.quiet() || u_core.load_queue.size() != 0 ||
             u_core.store_queue.size() != 0 || !u_peer0.idle() || !u_peer1.idle() || !u_home.idle());
endtask

task automatic wait_core_quiet();
  do next_cycle(); while (!u_core.idle());
endtask

// racing event resolved, abort report still held
task automatic settle(longint unsigned start, int count, string what);
  int waited;
  waited = 0;
  forever begin
    if (seen_ctrl.size() >= count && seen_ctrl[count-1].done) break;
    if (first_abort_since(start) >= 0 && u_core.quiet()) break;
    next_cycle();
    if (++waited > 4000) fail($sformatf("%s: the transaction neither ended nor aborted in 4000 cycles", what));
  end
  idle_cycles(16);
endtask

// A transaction stores full rows to E lines and loads R-only lines, then commits while an event
// races it. Events: 0 none, 1 SNP_SHARED probe, 2 SNP_INVAL probe, 3 irq, 4 peer 1 load, 5 peer 2 store.
// A negative delay fires the event that many cycles before the COMMIT is handed to the core.
typedef struct {
  bit              has_commit;
  bit              committed;
  longint unsigned accepted;
  longint unsigned answered;
  longint unsigned event_at;
  int              snoop;
  int              abort;
} race_t;

task automatic commit_race(line_t w_lines[$], line_t r_lines[$], line_t target, int kind, int delay, string what,
                           output race_t result);
  line_data_t old_w[$];
  line_data_t old_r[$];
  line_data_t expected;
  int first;
  int control;
  longint unsigned start;
  bit target_w;
  bit missed;
  adl_cause_e cause;
  make_exclusive(w_lines, old_w);
  if (r_lines.size() != 0) make_exclusive(r_lines, old_r);
  target_w = 1'b0;
  /*verilator unroll_disable*/
  foreach (w_lines[i]) if (w_lines[i] == target) target_w = 1'b1;

  start = cycle;
  first = u_core.store_log.size();
  control = seen_ctrl.size();
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (r_lines[i]) u_core.load(dw_at(r_lines[i], 2));
  /*verilator unroll_disable*/
  foreach (w_lines[i]) begin
    u_core.store(dw_at(w_lines[i], 2 * (i % 4)));
    u_core.store(dw_at(w_lines[i], 2 * (i % 4) + 1));
  end
  wait_core_quiet();
  idle_cycles(24);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);

  if (kind == 1 || kind == 2) begin
    arm_probe(target, kind == 2, what);
  end else if (kind == 4) begin
    u_home.hold_snoops = 1'b1;
    u_peer0.load(dw_at(target, 0));
    wait_snoop_queued(target, what);
  end else if (kind == 5) begin
    u_home.hold_snoops = 1'b1;
    u_peer1.store(dw_at(target, 5));
    wait_snoop_queued(target, what);
  end
  hold_abort_report(1'b1);
  next_cycle();
  if (delay < 0) begin
    if (kind == 3) drive_irq(1'b1);
    else fire_snoops();
    idle_cycles(-delay);
    u_core.control(CtrlCommit);
  end else begin
    u_core.control(CtrlCommit);
    idle_cycles(delay);
    if (kind == 3) drive_irq(1'b1);
    else fire_snoops();
  end
  settle(start, control + 2, what);
  if (kind == 3) drive_irq(1'b0);
  hold_abort_report(1'b0);
  settle_all();

  // the core presents nothing of a transaction whose report it has seen, so COMMIT may be missing
  result.has_commit = seen_ctrl.size() > control + 1;
  result.accepted = result.has_commit ? seen_ctrl[control+1].accepted : 0;
  result.answered = result.has_commit ? seen_ctrl[control+1].answered : 0;
  result.committed = result.has_commit && seen_ctrl[control+1].rsp.status == StatusOk;
  result.snoop = (kind == 0 || kind == 3) ? -1 : snoop_since(target, start);
  result.event_at = (kind == 3) ? seen_irq_rise : (result.snoop >= 0) ? seen_snoops[result.snoop].at : 0;
  result.abort = first_abort_since(start);
  if (kind != 0 && kind != 3 && result.snoop < 0) fail($sformatf("%s: setup: no snoop of the target line", what));

  cause = (kind == 3) ? CauseInterrupt : CauseNontxConflict;
  if (result.committed) begin
    expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
    if (aborts_since(start) != 0) fail($sformatf("%s: an abort report followed a commit answered OK", what));
  end else begin
    if (result.has_commit) expect_ctrl(control + 1, CtrlCommit, StatusAborted, -1, cause, 8'h00, what);
    expect_one_abort(start, cause, what);
    if (result.snoop >= 0) check_abort_bound(result.snoop, result.abort, what);
    if (kind == 0) fail($sformatf("%s: a transaction with nothing racing it did not commit", what));
    if (kind == 4 && !target_w) fail($sformatf("%s: SNP_SHARED of a line only in the read set aborted", what));
  end

  // snoop outcome against the commit
  if (result.snoop >= 0) begin
    if (!seen_snoops[result.snoop].answered) fail($sformatf("%s: the snoop was not answered", what));
    if (target_w && result.committed) begin
      if (!seen_snoops[result.snoop].data) begin
        fail($sformatf("%s: the snoop of a committed line was answered without data", what));
      end
    end else if (target_w) begin
      if (seen_snoops[result.snoop].data || seen_snoops[result.snoop].state != MesiI) begin
        fail($sformatf("%s: the snoop that aborted the transaction was answered %s with data %0d, expected I without data",
                       what, seen_snoops[result.snoop].state.name(), seen_snoops[result.snoop].data));
      end
    end else if (seen_snoops[result.snoop].data) begin
      fail($sformatf("%s: the snoop of a clean read-set line was answered with data", what));
    end
  end

  /*verilator unroll_disable*/
  foreach (w_lines[i]) begin
    expected = result.committed ? with_stores(w_lines[i], old_w[i], first) : old_w[i];
    if (w_lines[i] == target && kind == 4) same_line(target, u_peer0.data[target], expected, {what, ", snooping peer"});
    if (!(w_lines[i] == target && (kind == 2 || kind == 4))) begin
      core_sees(w_lines[i], expected, what, missed);
      if (!result.committed && !missed) fail($sformatf("%s: a line of the aborted write set still hit", what));
      if (result.committed && missed) fail($sformatf("%s: a committed line was lost from the cache", what));
    end
    peer_sees(1, w_lines[i], expected, what);
  end
endtask

function automatic string race_text(race_t result);
  if (!result.has_commit) return "aborted before COMMIT was presented";
  return $sformatf("%s, event %0d cycles after COMMIT acceptance, answered %0d cycles after acceptance",
                   result.committed ? "committed" : "aborted", longint'(result.event_at) - longint'(result.accepted),
                   result.answered - result.accepted);
endfunction

// Design review DR2 at the first commit cycle. S1 follows the cycle in which a snoop is
// accepted, and the commit takes the two cycles before its response.
task automatic test_tx_snoop_commit_cycle();
  race_t result;
  line_t lines[$];
  line_t none[$];
  int unsigned tag;
  int unsigned latency;
  longint s1;
  longint first_commit;
  bit at_first;
  bit before_first;
  string what;
  tx_start();
  tag = 1;
  lines = '{set_line(10, tag), set_line(11, tag), set_line(12, tag)};
  commit_race(lines, none, lines[0], 0, 0, "reference commit", result);
  latency = int'(result.answered - result.accepted);
  info($sformatf("commit with the write set drained answered %0d cycles after acceptance", latency));
  if (latency < 2) fail($sformatf("COMMIT answered %0d cycles after acceptance, two commit cycles need at least 2", latency));

  at_first = 1'b0;
  before_first = 1'b0;
  /*verilator unroll_disable*/
  for (int inval = 0; inval < 2; inval++) begin
    /*verilator unroll_disable*/
    for (int delay = -5; delay <= 8; delay++) begin
      tag++;
      lines = '{set_line(10, tag), set_line(11, tag), set_line(12, tag)};
      what = $sformatf("%s delay %0d", (inval != 0) ? "SNP_INVAL" : "SNP_SHARED", delay);
      commit_race(lines, none, lines[0], 1 + inval, delay, what, result);
      if (!result.has_commit) begin
        info($sformatf("%s: %s", what, race_text(result)));
        continue;
      end
      s1 = longint'(result.event_at) + 1;
      first_commit = result.committed ? longint'(result.answered) - 2 : longint'(result.accepted) + longint'(latency) - 2;
      info($sformatf("%s: %s, S1 at first commit cycle %0d", what, race_text(result), s1 - first_commit));
      if (!result.committed && s1 > first_commit) begin
        fail($sformatf("%s: a snoop in S1 during commit cycle %0d aborted the transaction", what, s1 - first_commit + 1));
      end
      if (s1 == first_commit) at_first = 1'b1;
      if (s1 == first_commit - 1) before_first = 1'b1;
    end
  end
  if (!at_first || !before_first) begin
    fail($sformatf("scenario not reached: snoop in S1 in the first commit cycle %0d, in the cycle before %0d", at_first,
                   before_first));
  end
  finish_test();
endtask

// Design review DR2: conflicting and harmless snoops from the peers around the commit of a larger
// write set. Either every line commits or none does.
task automatic test_tx_dr2();
  race_t result;
  line_t w_lines[$];
  line_t r_lines[$];
  line_t target;
  int unsigned tag;
  int commits;
  int aborts;
  string what;
  string kinds[6];
  kinds = '{"none", "SNP_SHARED probe", "SNP_INVAL probe", "irq", "peer load", "peer store"};
  tx_start();
  tag = 1;
  commits = 0;
  aborts = 0;
  /*verilator unroll_disable*/
  for (int variant = 0; variant < 4; variant++) begin
    /*verilator unroll_disable*/
    for (int delay = -4; delay <= 6; delay++) begin
      tag++;
      w_lines.delete();
      r_lines.delete();
      /*verilator unroll_disable*/
      for (int i = 0; i < 6; i++) w_lines.push_back(set_line(16 + 3 * i, tag));
      r_lines.push_back(set_line(17, tag));
      r_lines.push_back(set_line(20, tag));
      target = (variant == 0 || variant == 1) ? w_lines[variant * 3] : r_lines[variant - 2];
      what = $sformatf("%s on a %s line, delay %0d", kinds[(variant == 1) ? 2 : (variant == 2) ? 5 : 4],
                       (variant < 2) ? "write-set" : "read-set", delay);
      commit_race(w_lines, r_lines, target, (variant == 1) ? 2 : (variant == 2) ? 5 : 4, delay, what, result);
      info($sformatf("%s: %s", what, race_text(result)));
      if (variant < 3) begin
        if (result.committed) commits++;
        else aborts++;
      end
    end
  end
  if (commits == 0 || aborts == 0) begin
    fail($sformatf("scenario not reached: conflicting snoops gave %0d commits and %0d aborts", commits, aborts));
  end
  finish_test();
endtask

// Design review DR4: irq from before the commit to after it, then a fill that needs a write-set
// victim arriving around the commit.
task automatic test_tx_dr4();
  race_t result;
  line_t lines[$];
  line_t none[$];
  line_t set_lines[$];
  line_t late;
  line_data_t old_values[$];
  line_data_t expected;
  int unsigned tag;
  int unsigned latency;
  int control;
  int first;
  longint first_commit;
  longint unsigned start;
  longint unsigned read_at;
  bit cycle_two;
  bit cycle_one;
  bit missed;
  bit committed;
  int commits;
  int aborts;
  string what;
  tx_start();
  tag = 1;
  lines = '{set_line(3, tag), set_line(4, tag), set_line(5, tag)};
  commit_race(lines, none, lines[0], 0, 0, "reference commit", result);
  latency = int'(result.answered - result.accepted);
  cycle_one = 1'b0;
  cycle_two = 1'b0;
  /*verilator unroll_disable*/
  for (int delay = -5; delay <= 8; delay++) begin
    tag++;
    lines = '{set_line(3, tag), set_line(4, tag), set_line(5, tag)};
    what = $sformatf("irq delay %0d", delay);
    commit_race(lines, none, lines[0], 3, delay, what, result);
    if (!result.has_commit) begin
      info($sformatf("%s: %s", what, race_text(result)));
      continue;
    end
    first_commit = result.committed ? longint'(result.answered) - 2 : longint'(result.accepted) + longint'(latency) - 2;
    info($sformatf("%s: %s, irq at first commit cycle %0d", what, race_text(result),
                   longint'(result.event_at) - first_commit));
    if (!result.committed && longint'(result.event_at) > first_commit) begin
      fail($sformatf("%s: irq first high in commit cycle %0d aborted the transaction", what,
                     longint'(result.event_at) - first_commit + 1));
    end
    if (result.committed && longint'(result.event_at) == first_commit + 1) cycle_two = 1'b1;
    if (result.committed && longint'(result.event_at) == first_commit) cycle_one = 1'b1;
  end
  if (!cycle_two) fail("scenario not reached: no committed transaction saw irq rise in its second commit cycle");
  if (!cycle_one) info("no committed transaction saw irq rise in its first commit cycle");

  // A plain load issued before BEGIN misses into a set whose eight ways the transaction writes.
  // Its fill can only evict a write-set line, so it aborts before the commit and waits during it.
  commits = 0;
  aborts = 0;
  /*verilator unroll_disable*/
  for (int trial = 0; trial < 24; trial++) begin
    what = $sformatf("capacity fill, trial %0d", trial);
    set_lines.delete();
    /*verilator unroll_disable*/
    for (int way = 0; way < 8; way++) set_lines.push_back(set_line(30 + trial % 8, 10 + 9 * (trial / 8) + way));
    late = set_line(30 + trial % 8, 10 + 9 * (trial / 8) + 8);
    make_exclusive(set_lines, old_values);
    u_home.miss_latency_min = 56 + trial;
    u_home.miss_latency_max = 56 + trial;
    u_core.load(dw_at(late, 0));
    while (u_home.reads_of(late) == 0) next_cycle();
    read_at = cycle;
    next_cycle();
    u_home.miss_latency_min = 20;
    u_home.miss_latency_max = 60;

    start = cycle;
    first = u_core.store_log.size();
    control = seen_ctrl.size();
    hold_abort_report(1'b1);
    u_core.control(CtrlBegin);
    /*verilator unroll_disable*/
    foreach (set_lines[i]) begin
      u_core.store(dw_at(set_lines[i], 4));
      u_core.store(dw_at(set_lines[i], 5));
    end
    while (cycle < read_at + 68) next_cycle();
    u_core.control(CtrlCommit);
    settle(start, control + 2, what);
    hold_abort_report(1'b0);
    settle_all();
    expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
    committed = seen_ctrl.size() > control + 1 && seen_ctrl[control+1].rsp.status == StatusOk;
    if (committed) begin
      commits++;
      expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
      if (aborts_since(start) != 0) fail($sformatf("%s: an abort report followed a commit answered OK", what));
      info($sformatf("%s: fill %0d cycles after the read, COMMIT accepted %0d and answered %0d cycles after it, committed",
                     what, seen_fills[fill_of(late, start)].at - read_at, seen_ctrl[control+1].accepted - read_at,
                     seen_ctrl[control+1].answered - read_at));
    end else begin
      aborts++;
      if (seen_ctrl.size() > control + 1) expect_ctrl(control + 1, CtrlCommit, StatusAborted, -1, CauseCapacity, 8'h00, what);
      expect_one_abort(start, CauseCapacity, what);
      info($sformatf("%s: fill %0d cycles after the read, abort report %0d cycles after it", what,
                     seen_fills[fill_of(late, start)].at - read_at, seen_aborts[first_abort_since(start)].raised - read_at));
    end
    /*verilator unroll_disable*/
    foreach (set_lines[i]) begin
      expected = committed ? with_stores(set_lines[i], old_values[i], first) : old_values[i];
      peer_sees(1, set_lines[i], expected, what);
    end
  end
  if (commits == 0 || aborts == 0) begin
    fail($sformatf("scenario not reached: the capacity fill sweep gave %0d commits and %0d aborts", commits, aborts));
  end
  finish_test();
endtask

// A control operation of a transaction races an abort from a snoop (source 0) or irq (source 1).
// Operations: 0 nested BEGIN, 1 inner COMMIT, 2 outermost COMMIT. The report is held until every
// operation of the transaction is answered, as a core does that still has them in flight.
task automatic op_race(line_t lines[$], int op, int source, int delay, string what, output bit committed,
                       output bit first_ok);
  line_data_t old_values[$];
  line_data_t expected;
  adl_ctrl_op_e ops[$];
  int depths[$];
  int control;
  int base;
  int first;
  int aborted_at;
  int abort;
  int answered;
  longint unsigned start;
  adl_cause_e cause;
  adl_ctrl_rsp_t rsp;
  bit missed;
  make_exclusive(lines, old_values);
  start = cycle;
  first = u_core.store_log.size();
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  if (op == 1) u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    u_core.store(dw_at(lines[i], 2 * (i % 4)));
    u_core.store(dw_at(lines[i], 2 * (i % 4) + 1));
  end
  wait_core_quiet();
  idle_cycles(24);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  if (op == 1) expect_ctrl(control + 1, CtrlBegin, StatusOk, 2, CauseNone, 8'h00, what);
  base = seen_ctrl.size();
  case (op)
    0: begin
      ops = '{CtrlBegin, CtrlCommit, CtrlCommit};
      depths = '{2, 1, 0};
    end
    1: begin
      ops = '{CtrlCommit, CtrlCommit};
      depths = '{1, 0};
    end
    default: begin
      ops = '{CtrlCommit};
      depths = '{0};
    end
  endcase
  if (source == 0) arm_probe(lines[0], 1'b1, what);
  next_cycle();
  if (delay < 0) begin
    if (source == 1) drive_irq(1'b1);
    else fire_snoops();
    idle_cycles(-delay);
  end
  /*verilator unroll_disable*/
  foreach (ops[i]) u_core.control(ops[i]);
  if (delay >= 0) begin
    idle_cycles(delay);
    if (source == 1) drive_irq(1'b1);
    else fire_snoops();
  end
  settle(start, base + ops.size(), what);
  if (source == 1) drive_irq(1'b0);
  hold_abort_report(1'b0);
  settle_all();

  // operations the core had not presented when it saw the report are never presented
  cause = (source == 1) ? CauseInterrupt : CauseNontxConflict;
  abort = first_abort_since(start);
  aborted_at = -1;
  answered = seen_ctrl.size() - base;
  if (answered < ops.size() && abort < 0) fail($sformatf("%s: %0d of %0d operations answered", what, answered, ops.size()));
  /*verilator unroll_disable*/
  foreach (ops[i]) begin
    if (i >= answered) break;
    rsp = seen_ctrl[base+i].rsp;
    if (rsp.status == StatusAborted) begin
      if (aborted_at < 0) aborted_at = i;
      expect_ctrl(base + i, ops[i], StatusAborted, -1, cause, 8'h00, what);
    end else begin
      if (aborted_at >= 0) begin
        fail($sformatf("%s: %s answered %s after an earlier operation of the transaction was answered ABORTED", what,
                       ops[i].name(), rsp.status.name()));
      end
      expect_ctrl(base + i, ops[i], StatusOk, depths[i], CauseNone, 8'h00, what);
      if (abort >= 0 && seen_ctrl[base+i].accepted >= seen_aborts[abort].raised) begin
        fail($sformatf("%s: %s accepted while the abort report was valid was answered OK", what, ops[i].name()));
      end
    end
  end
  if (aborted_at < 0 && answered < ops.size()) aborted_at = answered;
  committed = aborted_at < 0;
  first_ok = answered > 0 && seen_ctrl[base].rsp.status == StatusOk;
  if (committed) begin
    if (aborts_since(start) != 0) fail($sformatf("%s: an abort report followed a commit answered OK", what));
  end else begin
    expect_one_abort(start, cause, what);
  end
  info($sformatf("%s: %s, abort report %0d cycles after the first racing operation was accepted", what,
                 committed ? "committed" : $sformatf("aborted at operation %0d", aborted_at),
                 (abort >= 0 && answered > 0) ? longint'(seen_aborts[abort].raised) - longint'(seen_ctrl[base].accepted) : 0));
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    expected = committed ? with_stores(lines[i], old_values[i], first) : old_values[i];
    if (i != 0 || source != 0) begin
      core_sees(lines[i], expected, what, missed);
      if (!committed && !missed) fail($sformatf("%s: a line of the aborted write set still hit", what));
    end
    peer_sees(1, lines[i], expected, what);
  end
endtask

// BEGIN, inner and outermost COMMIT against snoop and irq aborts
task automatic test_tx_begin_commit_race();
  line_t lines[$];
  int unsigned tag;
  bit committed;
  bit first_ok;
  int won[3];
  int lost[3];
  string names[3];
  names = '{"nested BEGIN", "inner COMMIT", "outermost COMMIT"};
  tx_start();
  tag = 1;
  /*verilator unroll_disable*/
  for (int op = 0; op < 3; op++) begin
    won[op] = 0;
    lost[op] = 0;
    /*verilator unroll_disable*/
    for (int source = 0; source < 2; source++) begin
      /*verilator unroll_disable*/
      for (int delay = -3; delay <= 8; delay++) begin
        tag++;
        lines = '{set_line(40, tag), set_line(41, tag)};
        op_race(lines, op, source, delay, $sformatf("%s against %s, delay %0d", names[op],
                                                    (source != 0) ? "irq" : "SNP_INVAL", delay), committed, first_ok);
        if (first_ok) won[op]++;
        else lost[op]++;
      end
    end
    if (won[op] == 0 || lost[op] == 0) begin
      fail($sformatf("scenario not reached: %s answered OK in %0d races and lost to the abort in %0d", names[op],
                     won[op], lost[op]));
    end
  end
  finish_test();
endtask

// Design review DR5: a nested BEGIN racing an asynchronous abort, a COMMIT answered in ABORTED,
// and the core's plain accesses after it accepts the report
task automatic test_tx_dr5();
  line_t lines[$];
  line_t x;
  line_t y;
  line_data_t old_values[$];
  int unsigned tag;
  int control;
  bit committed;
  bit first_ok;
  int begun;
  bit missed;
  int raced;
  longint unsigned start;
  tx_registers_t prior;
  tx_registers_t after;
  string what;
  tx_start();
  tag = 1;
  raced = 0;
  begun = 0;
  /*verilator unroll_disable*/
  for (int source = 0; source < 2; source++) begin
    /*verilator unroll_disable*/
    for (int delay = -3; delay <= 5; delay++) begin
      tag++;
      lines = '{set_line(42, tag), set_line(43, tag)};
      op_race(lines, 0, source, delay, $sformatf("nested BEGIN against %s, delay %0d", (source != 0) ? "irq" : "SNP_INVAL",
                                                delay), committed, first_ok);
      if (!first_ok) raced++;
      else if (!committed) begun++;
    end
  end
  if (raced == 0 || begun == 0) begin
    fail($sformatf("scenario not reached: nested BEGIN lost to the abort %0d times, was answered OK and then aborted %0d times",
                   raced, begun));
  end

  // A COMMIT waits for a store whose fill is slow when a snoop aborts the transaction. It is
  // answered with the pending cause, and the report stays valid until the core takes it.
  what = "COMMIT waiting in ABORTED";
  x = set_line(44, 1);
  y = set_line(44, 2);
  make_exclusive('{x}, old_values);
  read_tx_registers(prior);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_home.miss_latency_min = 300;
  u_home.miss_latency_max = 300;
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 0));
  u_core.store(dw_at(x, 1));
  u_core.store(dw_at(y, 2));
  u_core.control(CtrlCommit);
  while (seen_ctrl.size() < control + 2) next_cycle();
  u_home.miss_latency_min = 20;
  u_home.miss_latency_max = 60;
  idle_cycles(24);
  if (seen_ctrl[control+1].done) fail($sformatf("%s: setup: COMMIT answered before the store's fill", what));
  u_home.probe(x, 1'b1);
  wait_ctrl_done(control + 2, what);
  expect_ctrl(control + 1, CtrlCommit, StatusAborted, -1, CauseNontxConflict, 8'h00, what);
  idle_cycles(40);
  if (!seen_abort_open) fail($sformatf("%s: the abort report was dropped before it was accepted", what));
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseNontxConflict, what);
  read_tx_registers(after);
  if (after.aborts[CauseNontxConflict] != prior.aborts[CauseNontxConflict] + 1) begin
    fail($sformatf("%s: ABORTS_NONTX_CONFLICT went from %0d to %0d, expected one abort", what,
                   prior.aborts[CauseNontxConflict], after.aborts[CauseNontxConflict]));
  end
  /*verilator unroll_disable*/
  for (int cause = 1; cause < NumCauses; cause++) begin
    if (cause != int'(CauseNontxConflict) && after.aborts[cause] != prior.aborts[cause]) begin
      fail($sformatf("%s: the counter of cause %0d moved", what, cause));
    end
  end
  if (after.last_abort[2:0] != CauseNontxConflict || after.last_abort[15:8] != 0) begin
    fail($sformatf("%s: LAST_ABORT reads %08h", what, after.last_abort));
  end
  if (after.last_line != 32'(x) || after.last_line_high[5:0] != 6'(x >> 32)) begin
    fail($sformatf("%s: LAST_ABORT_LINE reads %08h %08h for line 0x%h", what, after.last_line_high, after.last_line, x));
  end
  if (after.commits != prior.commits) fail($sformatf("%s: COMMITS moved", what));
  expect_idle_status(what);

  // plain fallback, clean restart
  core_sees(x, old_values[0], what, missed);
  plain_store_visible(x, what);
  control = seen_ctrl.size();
  u_core.control(CtrlBegin);
  u_core.control(CtrlCommit);
  settle_all();
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, "BEGIN after the report");
  expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, "COMMIT after the report");
  finish_test();
endtask

// abort report within a bound
task automatic wait_abort_raised(longint unsigned from, int unsigned bound, string what);
  int unsigned waited;
  waited = 0;
  while (first_abort_since(from) < 0) begin
    next_cycle();
    if (++waited > bound) fail($sformatf("%s: no abort report within %0d cycles", what, bound));
  end
  leave_aborted();
endtask

// open transaction with full-row stores
task automatic open_transaction(line_t lines[$], string what);
  int control;
  control = seen_ctrl.size();
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    u_core.store(dw_at(lines[i], 2 * (i % 4)));
    u_core.store(dw_at(lines[i], 2 * (i % 4) + 1));
  end
  wait_core_quiet();
  idle_cycles(24);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
endtask

// values from before an aborted transaction
task automatic expect_vanished(line_t lines[$], line_data_t old_values[$], string what);
  bit missed;
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    core_sees(lines[i], old_values[i], what, missed);
    if (!missed) fail($sformatf("%s: line 0x%h written by the aborted transaction still hit", what, lines[i]));
    peer_sees(1, lines[i], old_values[i], what);
  end
endtask

task automatic test_tx_interrupt();
  line_t x;
  line_t y;
  line_t m;
  line_data_t old_values[$];
  line_data_t y_values[$];
  longint unsigned start;
  int control;
  tx_registers_t prior;
  tx_registers_t after;
  string what;
  bit missed;
  tx_start();

  // irq in ACTIVE while the outermost COMMIT waits for a slow fill, the report held for 60 cycles
  // with irq dropped meanwhile
  what = "irq in ACTIVE";
  x = set_line(45, 1);
  y = set_line(46, 1);
  m = set_line(46, 2);
  make_exclusive('{x}, old_values);
  make_exclusive('{y}, y_values);
  read_tx_registers(prior);
  hold_abort_report(1'b1);
  open_transaction('{x}, what);
  control = seen_ctrl.size();
  u_home.miss_latency_min = 300;
  u_home.miss_latency_max = 300;
  u_core.load(dw_at(y, 3));
  u_core.store(dw_at(m, 1));
  u_core.control(CtrlCommit);
  while (seen_ctrl.size() < control + 1) next_cycle();
  u_home.miss_latency_min = 20;
  u_home.miss_latency_max = 60;
  idle_cycles(10);
  if (seen_ctrl[control].done) fail($sformatf("%s: setup: COMMIT answered before the store's fill", what));
  start = cycle;
  drive_irq(1'b1);
  wait_abort_raised(start, 8, what);
  wait_ctrl_done(control + 1, what);
  expect_ctrl(control, CtrlCommit, StatusAborted, -1, CauseInterrupt, 8'h00, what);
  idle_cycles(10);
  drive_irq(1'b0);
  idle_cycles(50);
  if (!seen_abort_open) fail($sformatf("%s: the abort report was not held until accepted", what));
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseInterrupt, what);
  expect_vanished('{x}, old_values, what);
  read_tx_registers(after);
  if (after.aborts[CauseInterrupt] != prior.aborts[CauseInterrupt] + 1) fail($sformatf("%s: ABORTS_INTERRUPT did not count it", what));
  if (after.last_abort[2:0] != CauseInterrupt || after.last_abort[15:8] != 0) begin
    fail($sformatf("%s: LAST_ABORT reads %08h", what, after.last_abort));
  end
  if (after.last_line != 0 || after.last_line_high != 0) fail($sformatf("%s: LAST_ABORT_LINE is set for an interrupt", what));

  // irq in IDLE has no effect, and a later transaction commits
  what = "irq pulse in IDLE";
  x = set_line(45, 2);
  make_exclusive('{x}, old_values);
  start = cycle;
  drive_irq(1'b1);
  idle_cycles(6);
  drive_irq(1'b0);
  idle_cycles(4);
  control = seen_ctrl.size();
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 2));
  u_core.control(CtrlCommit);
  settle_all();
  expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
  if (aborts_since(start) != 0) fail($sformatf("%s: an abort report was raised", what));

  // irq already high at BEGIN: the transaction aborts at once and its store never shows
  what = "irq high at BEGIN";
  x = set_line(45, 3);
  make_exclusive('{x}, old_values);
  start = cycle;
  hold_abort_report(1'b1);
  drive_irq(1'b1);
  idle_cycles(2);
  control = seen_ctrl.size();
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 2));
  u_core.control(CtrlCommit);
  settle(start, control + 2, what);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  if (seen_ctrl.size() > control + 1) expect_ctrl(control + 1, CtrlCommit, StatusAborted, -1, CauseInterrupt, 8'h00, what);
  info($sformatf("%s: %0d operations of the transaction presented", what, seen_ctrl.size() - control));
  drive_irq(1'b0);
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseInterrupt, what);
  core_sees(x, old_values[0], what, missed);
  peer_sees(1, x, old_values[0], what);

  // irq in ABORTED after a conflict keeps the first cause and raises no second report
  what = "irq in ABORTED";
  x = set_line(45, 4);
  make_exclusive('{x}, old_values);
  read_tx_registers(prior);
  hold_abort_report(1'b1);
  open_transaction('{x}, what);
  start = cycle;
  u_home.probe(x, 1'b1);
  wait_abort_raised(start, 40, what);
  drive_irq(1'b1);
  idle_cycles(20);
  hold_abort_report(1'b0);
  idle_cycles(20);
  drive_irq(1'b0);
  settle_all();
  expect_one_abort(start, CauseNontxConflict, what);
  read_tx_registers(after);
  if (after.aborts[CauseInterrupt] != prior.aborts[CauseInterrupt]) fail($sformatf("%s: ABORTS_INTERRUPT counted", what));
  expect_vanished('{x}, old_values, what);
  finish_test();
endtask

// Stale accesses: a stream of loads and stores of the transaction meets a conflict abort. The
// core stops presenting at the report, so the accesses accepted from the abort edge until then
// reach the block in ABORTED. Every store of the transaction vanishes, and no load of it, stale or
// not, leaves a line in the next transaction's read set.
task automatic test_tx_aborted_stale();
  line_t x;
  line_t loaded[$];
  line_t stored[$];
  line_data_t x_values[$];
  line_data_t loaded_values[$];
  line_data_t stored_values[$];
  longint unsigned start;
  longint unsigned raised;
  int control;
  int first_load;
  int first_store;
  int stale_loads;
  int stale_stores;
  int unsigned tag;
  string what;
  bit missed;
  tx_start();
  tag = 1;
  stale_loads = 0;
  stale_stores = 0;
  /*verilator unroll_disable*/
  for (int delay = 0; delay < 12; delay++) begin
    tag++;
    what = $sformatf("accesses around a conflict abort, delay %0d", delay);
    x = set_line(47, tag);
    loaded.delete();
    stored.delete();
    /*verilator unroll_disable*/
    for (int k = 0; k < 8; k++) begin
      loaded.push_back(set_line(48 + k, tag));
      stored.push_back(set_line(56 + k % 8, 40 + tag));
    end
    make_exclusive('{x}, x_values);
    make_exclusive(loaded, loaded_values);
    make_exclusive(stored, stored_values);
    hold_abort_report(1'b1);
    open_transaction('{x}, what);
    arm_probe(x, 1'b1, what);
    start = cycle;
    first_load = u_core.load_log.size();
    first_store = u_core.store_log.size();
    next_cycle();
    foreach (loaded[k]) begin
      u_core.load(dw_at(loaded[k], k % 8));
      u_core.store(dw_at(stored[k], k % 8), 8'h0f);
    end
    idle_cycles(delay);
    fire_snoops();
    wait_abort_raised(start, 200, what);
    raised = seen_aborts[first_abort_since(start)].raised;
    while (!u_core.quiet() || u_core.outstanding_count() != 0) next_cycle();
    idle_cycles(20);
    if (!seen_abort_open) fail($sformatf("%s: the abort report was dropped before it was accepted", what));
    /*verilator unroll_disable*/
    for (int i = first_load; i < u_core.load_log.size(); i++) if (u_core.load_log[i].accepted >= raised) stale_loads++;
    /*verilator unroll_disable*/
    for (int i = first_store; i < u_core.store_log.size(); i++) if (u_core.store_log[i].accepted >= raised) stale_stores++;
    hold_abort_report(1'b0);
    settle_all();
    expect_one_abort(start, CauseNontxConflict, what);

    // dropped stores
    foreach (stored[k]) begin
      core_sees(stored[k], stored_values[k], what, missed);
      peer_sees(1, stored[k], stored_values[k], what);
    end

    // no stale read set
    start = cycle;
    control = seen_ctrl.size();
    u_core.control(CtrlBegin);
    u_core.load(dw_at(set_line(63, 100 + tag), 0));
    settle_all();
    foreach (loaded[k]) u_peer0.store(dw_at(loaded[k], 7));
    settle_all();
    u_core.control(CtrlCommit);
    settle_all();
    expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
    expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
    if (aborts_since(start) != 0) fail($sformatf("%s: a write to a line loaded by the aborted transaction aborted the next one", what));
  end
  info($sformatf("accesses accepted after the abort report rose: %0d loads, %0d stores", stale_loads, stale_stores));
  if (stale_loads == 0 || stale_stores == 0) fail("scenario not reached: no load or no store was accepted in ABORTED");
  finish_test();
endtask

// nesting to seven, BEGIN at seven, inner commits and STATUS
task automatic test_tx_nesting();
  line_t x;
  line_t y;
  line_data_t old_values[$];
  line_data_t expected;
  longint unsigned start;
  int control;
  int first;
  tx_registers_t prior;
  tx_registers_t after;
  logic [ApbDataWidth-1:0] status;
  string what;
  bit missed;
  tx_start();
  x = set_line(52, 1);
  y = set_line(53, 1);

  // BEGIN at depth 7 aborts with the nesting cause and no report
  what = "nesting abort";
  make_exclusive('{x}, old_values);
  read_tx_registers(prior);
  start = cycle;
  control = seen_ctrl.size();
  /*verilator unroll_disable*/
  for (int depth = 1; depth <= 7; depth++) begin
    u_core.control(CtrlBegin);
    u_core.store(dw_at(x, depth));
  end
  u_core.control(CtrlBegin);
  u_core.control(CtrlCommit);
  settle_all();
  /*verilator unroll_disable*/
  for (int depth = 1; depth <= 7; depth++) begin
    expect_ctrl(control + depth - 1, CtrlBegin, StatusOk, depth, CauseNone, 8'h00, $sformatf("%s, BEGIN %0d", what, depth));
  end
  expect_ctrl(control + 7, CtrlBegin, StatusAborted, 0, CauseNesting, 8'h00, what);
  expect_ctrl(control + 8, CtrlCommit, StatusError, 0, CauseNone, 8'h00, {what, ", COMMIT in IDLE after it"});
  if (aborts_since(start) != 0) fail($sformatf("%s: the nesting abort raised an abort report", what));
  read_tx_registers(after);
  if (after.aborts[CauseNesting] != prior.aborts[CauseNesting] + 1) fail($sformatf("%s: ABORTS_NESTING did not count it", what));
  if (after.last_abort[2:0] != CauseNesting) fail($sformatf("%s: LAST_ABORT reads %08h", what, after.last_abort));
  if (after.commits != prior.commits) fail($sformatf("%s: COMMITS moved", what));
  expect_idle_status(what);
  expect_vanished('{x}, old_values, what);

  // depth bookkeeping, STATUS at each depth, stores held until the outermost commit
  what = "nested commits";
  make_exclusive('{y}, old_values);
  read_tx_registers(prior);
  first = u_core.store_log.size();
  control = seen_ctrl.size();
  /*verilator unroll_disable*/
  for (int depth = 1; depth <= 7; depth++) begin
    u_core.control(CtrlBegin);
    u_core.store(dw_at(y, depth % 8));
    settle_all();
    read_register(12'h008, status);
    if (status != (32'h1 | (32'(depth) << 4))) fail($sformatf("%s: STATUS reads %08h at depth %0d", what, status, depth));
  end
  /*verilator unroll_disable*/
  for (int depth = 7; depth >= 2; depth--) begin
    u_core.control(CtrlCommit);
    settle_all();
    read_register(12'h008, status);
    if (status != (32'h1 | (32'(depth - 1) << 4))) begin
      fail($sformatf("%s: STATUS reads %08h after the commit at depth %0d", what, status, depth));
    end
  end
  if (u_home.l2_line(y) != old_values[0]) fail($sformatf("%s: a store left the cache before the outermost commit", what));
  u_core.control(CtrlCommit);
  settle_all();
  /*verilator unroll_disable*/
  for (int i = 0; i < 7; i++) expect_ctrl(control + i, CtrlBegin, StatusOk, i + 1, CauseNone, 8'h00, what);
  /*verilator unroll_disable*/
  for (int i = 0; i < 7; i++) expect_ctrl(control + 7 + i, CtrlCommit, StatusOk, 6 - i, CauseNone, 8'h00, what);
  expect_idle_status(what);
  read_tx_registers(after);
  if (after.commits != prior.commits + 1) fail($sformatf("%s: COMMITS went from %0d to %0d, expected one outermost commit",
                                                        what, prior.commits, after.commits));
  expected = with_stores(y, old_values[0], first);
  core_sees(y, expected, what, missed);
  peer_sees(1, y, expected, what);

  // an abort at depth 3 ends the whole transaction
  what = "abort at depth 3";
  y = set_line(53, 2);
  make_exclusive('{y}, old_values);
  control = seen_ctrl.size();
  /*verilator unroll_disable*/
  for (int depth = 1; depth <= 3; depth++) begin
    u_core.control(CtrlBegin);
    u_core.store(dw_at(y, 2 * depth - 2));
    u_core.store(dw_at(y, 2 * depth - 1));
  end
  u_core.control(CtrlAbort, 8'h03);
  u_core.control(CtrlCommit);
  u_core.control(CtrlAbort, 8'h04);
  settle_all();
  expect_ctrl(control + 3, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h03, what);
  expect_ctrl(control + 4, CtrlCommit, StatusError, 0, CauseNone, 8'h00, what);
  expect_ctrl(control + 5, CtrlAbort, StatusError, 0, CauseNone, 8'h00, what);
  expect_vanished('{y}, old_values, what);
  finish_test();
endtask

// explicit aborts with their codes, over E and M lines
task automatic test_tx_explicit_abort();
  line_t clean[$];
  line_t dirty[$];
  line_t loaded;
  line_data_t clean_values[$];
  line_data_t dirty_values[$];
  line_data_t loaded_values[$];
  logic [7:0] codes[3];
  longint unsigned start;
  int control;
  tx_registers_t prior;
  tx_registers_t after;
  string what;
  bit missed;
  tx_start();
  codes = '{8'ha5, 8'h00, 8'hff};
  /*verilator unroll_disable*/
  foreach (codes[k]) begin
    what = $sformatf("explicit abort code %02h", codes[k]);
    clean = '{set_line(54, k + 1), set_line(55, k + 1)};
    dirty = '{set_line(56, k + 1), set_line(57, k + 1)};
    loaded = set_line(58, k + 1);
    make_exclusive(clean, clean_values);
    make_dirty(dirty, dirty_values);
    make_exclusive('{loaded}, loaded_values);
    read_tx_registers(prior);
    start = cycle;
    control = seen_ctrl.size();
    u_core.control(CtrlBegin);
    u_core.load(dw_at(loaded, 1));
    /*verilator unroll_disable*/
    foreach (clean[i]) u_core.store(dw_at(clean[i], i + 2), 8'hf0);
    /*verilator unroll_disable*/
    foreach (dirty[i]) u_core.store(dw_at(dirty[i], i + 4));
    u_core.load(dw_at(clean[0], 2));
    wait_core_quiet();
    idle_cycles(20 * k);
    u_core.control(CtrlAbort, codes[k]);
    settle_all();
    expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
    expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, codes[k], what);
    if (aborts_since(start) != 0) fail($sformatf("%s: an explicit abort raised an abort report", what));
    read_tx_registers(after);
    if (after.last_abort != {16'h0, codes[k], 5'h0, 3'(CauseExplicit)}) begin
      fail($sformatf("%s: LAST_ABORT reads %08h", what, after.last_abort));
    end
    if (after.aborts[CauseExplicit] != prior.aborts[CauseExplicit] + 1) fail($sformatf("%s: ABORTS_EXPLICIT did not count it", what));
    if (after.last_line != 0 || after.last_line_high != 0) fail($sformatf("%s: LAST_ABORT_LINE is set", what));
    expect_idle_status(what);

    // the home node kept the values from before the transaction of every clean line it wrote
    /*verilator unroll_disable*/
    foreach (clean[i]) begin
      same_line(clean[i], u_home.l2_line(clean[i]), clean_values[i], {what, ", L2 copy"});
    end
    /*verilator unroll_disable*/
    foreach (clean[i]) begin
      core_sees(clean[i], clean_values[i], what, missed);
      peer_sees(0, clean[i], clean_values[i], what);
    end
    /*verilator unroll_disable*/
    foreach (dirty[i]) begin
      core_sees(dirty[i], dirty_values[i], what, missed);
      peer_sees(0, dirty[i], dirty_values[i], what);
    end
    core_sees(loaded, loaded_values[0], what, missed);
    if (missed) fail($sformatf("%s: a line the transaction only read was dropped", what));
  end
  finish_test();
endtask

// WB_ACK hold
task automatic hold_acks();
  u_home.ack_delay = 1_000_000;
endtask

task automatic release_acks();
  u_home.ack_delay = 0;
  /*verilator unroll_disable*/
  foreach (u_home.ack_queue[i]) u_home.ack_queue[i].ready_at = cycle;
endtask

task automatic wait_req(line_t line, adl_req_op_e op, longint unsigned from, string what);
  int waited;
  waited = 0;
  while (first_req_at(line, op, from) == 0) begin
    next_cycle();
    if (++waited > 2000) fail($sformatf("%s: no %s of line 0x%h", what, op.name(), line));
  end
endtask

function automatic bit ack_seen(line_t line, longint unsigned from);
  /*verilator unroll_disable*/
  foreach (seen_acks[i]) if (seen_acks[i].line == line && seen_acks[i].at >= from) return 1'b1;
  return 1'b0;
endfunction

// A transaction queued with its COMMIT must abort with a cause. The COMMIT, if the core presented
// it before it saw the report, is answered with that cause.
task automatic expect_aborted_commit(longint unsigned start, int commit, adl_cause_e cause, string what);
  settle(start, commit + 1, what);
  hold_abort_report(1'b0);
  settle_all();
  if (seen_ctrl.size() > commit) expect_ctrl(commit, CtrlCommit, StatusAborted, -1, cause, 8'h00, what);
  expect_one_abort(start, cause, what);
endtask

// a write set wider than a set's ways, a read set wider than a set's ways, and a read that
// finds only write-set ways
task automatic test_tx_capacity_abort();
  line_t lines[$];
  line_t extra;
  line_data_t old_values[$];
  longint unsigned start;
  int control;
  tx_registers_t prior;
  tx_registers_t after;
  string what;
  bit missed;
  tx_start();

  what = "write set of nine lines in one set";
  lines.delete();
  /*verilator unroll_disable*/
  for (int tag = 0; tag < 9; tag++) lines.push_back(set_line(59, tag));
  old_values.delete();
  /*verilator unroll_disable*/
  foreach (lines[i]) old_values.push_back(u_home.l2_line(lines[i]));
  read_tx_registers(prior);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.store(dw_at(lines[i], i % 8));
  u_core.control(CtrlCommit);
  expect_aborted_commit(start, control + 1, CauseCapacity, what);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  read_tx_registers(after);
  if (after.aborts[CauseCapacity] != prior.aborts[CauseCapacity] + 1) fail($sformatf("%s: ABORTS_CAPACITY did not count it", what));
  if (after.last_abort[2:0] != CauseCapacity || after.last_line != 0) begin
    fail($sformatf("%s: LAST_ABORT reads %08h, LAST_ABORT_LINE %08h", what, after.last_abort, after.last_line));
  end
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    core_sees(lines[i], old_values[i], what, missed);
    peer_sees(1, lines[i], old_values[i], what);
  end

  what = "read set of nine lines in one set";
  lines.delete();
  /*verilator unroll_disable*/
  for (int tag = 0; tag < 9; tag++) lines.push_back(set_line(60, tag));
  read_tx_registers(prior);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.load(dw_at(lines[i], i % 8));
  u_core.control(CtrlCommit);
  if (SigBuild != 0) begin
    settle(start, control + 2, what);
    hold_abort_report(1'b0);
    settle_all();
    read_tx_registers(after);
    expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, {what, ", adl-sig"});
    if (aborts_since(start) != 0) fail($sformatf("%s: adl-sig aborted on a read-set overflow", what));
    if (after.commits != prior.commits + 1) fail($sformatf("%s: COMMITS did not count the commit", what));
  end else begin
    expect_aborted_commit(start, control + 1, CauseCapacity, {what, ", adl-base"});
  end

  what = "read into a set of eight write-set lines";
  lines.delete();
  /*verilator unroll_disable*/
  for (int tag = 0; tag < 8; tag++) lines.push_back(set_line(61, tag));
  extra = set_line(61, 8);
  make_exclusive(lines, old_values);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  open_transaction(lines, what);
  u_core.load(dw_at(extra, 0));
  u_core.control(CtrlCommit);
  expect_aborted_commit(start, control + 1, CauseCapacity, what);
  expect_vanished(lines, old_values, what);
  finish_test();
endtask

// second review, case 5: a transactional store dropped by a fill error
task automatic test_tx_fill_error_store();
  line_t hit;
  line_t missing;
  line_t shared;
  line_data_t hit_values[$];
  line_data_t missing_value;
  line_data_t shared_values[$];
  longint unsigned start;
  int control;
  tx_registers_t prior;
  tx_registers_t after;
  string what;
  bit missed;
  bit error;
  int unsigned reads;
  tx_start();

  what = "fill error under a transactional store";
  hit = set_line(62, 1);
  missing = set_line(62, 2);
  make_exclusive('{hit}, hit_values);
  missing_value = u_home.l2_line(missing);
  read_tx_registers(prior);
  if (prior.fill_error[0]) fail($sformatf("%s: FILL_ERROR set after reset", what));
  u_home.forced_errors.push_back(missing);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.store(dw_at(hit, 0));
  u_core.store(dw_at(hit, 1));
  u_core.store(dw_at(missing, 3));
  u_core.control(CtrlCommit);
  expect_aborted_commit(start, control + 1, CauseCapacity, what);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  read_tx_registers(after);
  if (!after.fill_error[0]) fail($sformatf("%s: FILL_ERROR not set", what));
  if (after.store_drops != prior.store_drops + 1) fail($sformatf("%s: STORE_DROPS went from %0d to %0d", what,
                                                               prior.store_drops, after.store_drops));
  if (after.aborts[CauseCapacity] != prior.aborts[CauseCapacity] + 1) fail($sformatf("%s: ABORTS_CAPACITY did not count it", what));
  if (after.last_abort[2:0] != CauseCapacity) fail($sformatf("%s: LAST_ABORT reads %08h", what, after.last_abort));
  core_sees(hit, hit_values[0], what, missed);
  peer_sees(1, hit, hit_values[0], what);
  peer_sees(1, missing, missing_value, what);
  u_apb.write(12'h010, 32'h1, error);
  if (error) fail($sformatf("%s: write-one-to-clear of FILL_ERROR raised PSLVERR", what));
  read_tx_registers(after);
  if (after.fill_error[0]) fail($sformatf("%s: FILL_ERROR did not clear", what));

  // the upgrade of an S line in the read set gets the errored fill
  what = "fill error under a transactional upgrade";
  shared = set_line(62, 3);
  u_peer0.load(dw_at(shared, 0));
  settle_all();
  u_core.load(dw_at(shared, 0));
  settle_all();
  if (seen_fills[$].state != MesiS) fail($sformatf("%s: setup: the line was not granted S", what));
  shared_values = '{u_home.l2_line(shared)};
  u_home.forced_errors.push_back(shared);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.load(dw_at(shared, 4));
  u_core.store(dw_at(shared, 4), 8'h0f);
  u_core.control(CtrlCommit);
  expect_aborted_commit(start, control + 1, CauseCapacity, what);
  reads = u_home.reads_of(shared);
  core_sees(shared, shared_values[0], what, missed);
  if (!missed) fail($sformatf("%s: the S copy survived the errored upgrade", what));
  peer_sees(1, shared, shared_values[0], what);
  finish_test();
endtask

// a fill for a load of an aborted transaction arrives after the abort
task automatic late_fill_case(int mode, int unsigned tag, string what);
  line_t x;
  line_t y;
  line_t z;
  line_data_t z_values[$];
  longint unsigned start;
  longint unsigned ended;
  int control;
  int fill;
  tx_registers_t prior;
  tx_registers_t after;
  x = set_line(63, tag);
  y = set_line(1, tag);
  z = set_line(2, tag);
  if (mode == 2) make_exclusive('{z}, z_values);
  read_tx_registers(prior);
  start = cycle;
  control = seen_ctrl.size();
  u_home.miss_latency_min = 200;
  u_home.miss_latency_max = 200;
  u_core.control(CtrlBegin);
  if (mode == 2) begin
    u_core.store(dw_at(z, 0));
    u_core.store(dw_at(z, 1));
  end
  u_core.load(dw_at(x, 5));
  while (u_home.reads_of(x) == 0) next_cycle();
  u_home.miss_latency_min = 20;
  u_home.miss_latency_max = 60;
  if (mode == 2) begin
    idle_cycles(20);
    u_home.probe(z, 1'b1);
    wait_abort_raised(start, 60, what);
    ended = seen_aborts[$].raised;
  end else begin
    u_core.control(CtrlAbort, 8'h21);
    wait_ctrl_done(control + 2, what);
    expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h21, what);
    ended = seen_ctrl[control+1].answered;
  end

  // mode 1 starts the next transaction before the fill
  if (mode == 1) u_core.control(CtrlBegin);
  while (u_core.outstanding_count() != 0) next_cycle();
  fill = -1;
  /*verilator unroll_disable*/
  foreach (seen_fills[i]) if (seen_fills[i].line == x && seen_fills[i].at >= start) fill = i;
  if (fill < 0 || seen_fills[fill].at <= ended) fail($sformatf("%s: setup: the fill did not arrive after the abort", what));
  if (mode != 1) u_core.control(CtrlBegin);
  u_core.load(dw_at(y, 0));
  settle_all();

  // x is resident but in no read set, so a peer's write neither aborts nor is reported
  u_peer1.store(dw_at(x, 5));
  settle_all();
  u_core.control(CtrlCommit);
  settle_all();
  expect_ctrl(seen_ctrl.size() - 2, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  expect_ctrl(seen_ctrl.size() - 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
  if (aborts_since(ended + 1) != 0) fail($sformatf("%s: a write to the late-filled line aborted the next transaction", what));
  read_tx_registers(after);
  if (after.aborts[CauseConflict] != prior.aborts[CauseConflict] ||
      after.aborts[CauseNontxConflict] != prior.aborts[CauseNontxConflict] + ((mode == 2) ? 1 : 0)) begin
    fail($sformatf("%s: a conflict was counted for the late-filled line", what));
  end
endtask

task automatic test_tx_fill_after_abort();
  tx_start();
  late_fill_case(0, 1, "fill after an explicit abort");
  late_fill_case(1, 2, "fill inside the next transaction");
  late_fill_case(2, 3, "fill after a conflict abort");
  finish_test();
endtask

// a snoop of a line whose clean write-back waits in the write-back buffer
task automatic test_tx_snoop_clean_wb();
  line_t x;
  line_data_t dirty_values[$];
  line_data_t expected;
  longint unsigned start;
  int control;
  int first;
  int snoop;
  string what;
  /*verilator unroll_disable*/
  for (int variant = 0; variant < 4; variant++) begin
    what = $sformatf("%s while the WR_CLEAN %s", variant[0] ? "SNP_INVAL" : "SNP_SHARED",
                     variant[1] ? "waits for its WB_ACK" : "data waits for a credit");
    u_home.hold_dat_wb = !variant[1];
    tx_start();
    x = set_line(3, 10 + variant);
    make_dirty('{x}, dirty_values);
    start = cycle;
    control = seen_ctrl.size();
    first = u_core.store_log.size();
    if (variant[1]) hold_acks();
    u_core.control(CtrlBegin);
    u_core.store(dw_at(x, 0));
    wait_req(x, ReqWrClean, start, what);
    idle_cycles(30);
    if (ack_seen(x, start)) fail($sformatf("%s: setup: the WB_ACK came before the snoop", what));
    u_home.probe(x, variant[0]);
    wait_snoop_answered(x, start, what);
    snoop = snoop_since(x, start);
    if (!seen_snoops[snoop].data || seen_snoops[snoop].state != (variant[0] ? MesiI : MesiS)) begin
      fail($sformatf("%s: answered %s with data %0d, expected %s with data from the line", what,
                     seen_snoops[snoop].state.name(), seen_snoops[snoop].data, variant[0] ? "I" : "S"));
    end
    idle_cycles(20);
    same_line(x, u_home.l2_line(x), dirty_values[0], {what, ", snoop data"});
    if (aborts_since(start) != 0) fail($sformatf("%s: a snoop of a line outside the write set aborted", what));
    if (variant[1]) release_acks();
    else u_home.hold_dat_wb = 1'b0;
    u_core.control(CtrlCommit);
    settle_all();
    expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
    expected = with_stores(x, dirty_values[0], first);
    peer_sees(0, x, expected, what);
  end
  finish_test();
endtask

// Design review DR1: the clean copy of a dirty line before its first transactional store
task automatic test_tx_dr1();
  line_t x;
  line_data_t dirty_values[$];
  line_data_t expected;
  longint unsigned start;
  longint unsigned acked;
  int control;
  int first;
  int snoop;
  tx_registers_t after;
  string what;
  bit missed;

  // The copy waits for a write-back data credit, then a W hit is answered invalid. The home node
  // returns no write-back data credit from the reset on, so the copy cannot leave early.
  u_home.hold_dat_wb = 1'b1;
  tx_start();
  what = "W hit after the clean copy";
  x = set_line(4, 10);
  make_dirty('{x}, dirty_values);
  if (u_home.l2_line(x) == dirty_values[0]) fail($sformatf("%s: setup: the L2 already holds the dirty value", what));
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 0));
  u_core.store(dw_at(x, 1));
  u_core.store(dw_at(x, 5), 8'hc3);
  wait_req(x, ReqWrClean, start, what);
  idle_cycles(60);
  if (count_reqs(x, ReqWrClean, start) != 1) fail($sformatf("%s: %0d WR_CLEAN for one line", what,
                                                           count_reqs(x, ReqWrClean, start)));
  u_home.hold_dat_wb = 1'b0;
  while (!ack_seen(x, start)) next_cycle();
  acked = cycle;
  same_line(x, u_home.l2_line(x), dirty_values[0], {what, ", clean copy in the L2"});
  idle_cycles(40);
  if (count_reqs(x, ReqWrClean, start) != 1) fail($sformatf("%s: a second WR_CLEAN of the line", what));
  u_peer1.load(dw_at(x, 2));
  wait_abort_raised(acked, 200, what);
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(acked, CauseNontxConflict, what);
  snoop = snoop_since(x, acked);
  if (snoop < 0 || seen_snoops[snoop].state != MesiI || seen_snoops[snoop].data) begin
    fail($sformatf("%s: the W hit was not answered I without data", what));
  end
  check_abort_bound(snoop, first_abort_since(acked), what);
  same_line(x, u_peer1.data[x], dirty_values[0], {what, ", peer copy"});
  read_tx_registers(after);
  if (after.last_line != 32'(x) || after.last_line_high[5:0] != 6'(x >> 32)) begin
    fail($sformatf("%s: LAST_ABORT_LINE reads %08h %08h for line 0x%h", what, after.last_line_high, after.last_line, x));
  end
  core_sees(x, dirty_values[0], what, missed);
  if (!missed) fail($sformatf("%s: the W line still hit after the abort", what));

  // the WB_ACK is late: the line is still M, not W, so a snoop takes its data and does not abort
  what = "snoop before a late WB_ACK";
  x = set_line(4, 11);
  make_dirty('{x}, dirty_values);
  start = cycle;
  control = seen_ctrl.size();
  first = u_core.store_log.size();
  hold_acks();
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 0));
  wait_req(x, ReqWrClean, start, what);
  idle_cycles(40);
  u_home.probe(x, 1'b1);
  wait_snoop_answered(x, start, what);
  snoop = snoop_since(x, start);
  if (!seen_snoops[snoop].data) fail($sformatf("%s: the M line was answered without data", what));
  idle_cycles(20);
  if (aborts_since(start) != 0) fail($sformatf("%s: the snoop aborted before the store was written", what));
  release_acks();
  u_core.control(CtrlCommit);
  settle_all();
  expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);

  // after the commit the line answers with the committed data, not the clean copy
  expected = with_stores(x, dirty_values[0], first);
  peer_sees(0, x, expected, {what, ", after the commit"});

  what = "snoop after the commit of a cleaned line";
  x = set_line(4, 12);
  make_dirty('{x}, dirty_values);
  control = seen_ctrl.size();
  first = u_core.store_log.size();
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 2));
  u_core.store(dw_at(x, 3));
  u_core.control(CtrlCommit);
  settle_all();
  expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
  expected = with_stores(x, dirty_values[0], first);
  peer_sees(1, x, expected, what);
  finish_test();
endtask

// Design review DR3: aborts while transactional drains and clean copies are in flight. Afterwards
// no line may hold an aborted value, so an SNP_SHARED of each finds no M line.
task automatic test_tx_dr3();
  line_t lines[$];
  line_data_t old_values[$];
  longint unsigned start;
  longint unsigned stored;
  int control;
  int unsigned tag;
  int snoop;
  int base_stores;
  string modes[3];
  string what;
  bit missed;
  modes = '{"explicit abort", "irq abort", "explicit abort over dirty lines"};
  tx_start();
  tag = 1;
  /*verilator unroll_disable*/
  for (int mode = 0; mode < 3; mode++) begin
    /*verilator unroll_disable*/
    for (int delay = 0; delay < 12; delay++) begin
      tag++;
      what = $sformatf("%s %0d cycles after the last store", modes[mode], delay);
      lines = '{set_line(5, tag), set_line(6, tag), set_line(7, tag), set_line(8, tag)};
      if (mode == 2) make_dirty(lines, old_values);
      else make_exclusive(lines, old_values);
      start = cycle;
      control = seen_ctrl.size();
      base_stores = int'(u_core.stores_accepted);
      u_core.control(CtrlBegin);
      /*verilator unroll_disable*/
      foreach (lines[i]) begin
        u_core.store(dw_at(lines[i], 2 * i));
        u_core.store(dw_at(lines[i], 2 * i + 1));
      end
      while (u_core.stores_accepted < 64'(base_stores + 8)) next_cycle();
      stored = cycle;
      idle_cycles(delay);
      if (mode == 1) begin
        drive_irq(1'b1);
        wait_abort_raised(stored, 40, what);
        drive_irq(1'b0);
      end else begin
        u_core.control(CtrlAbort, 8'(8'h30 + delay));
        wait_ctrl_done(control + 2, what);
        expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'(8'h30 + delay), what);
      end
      settle_all();
      if (mode == 1) expect_one_abort(start, CauseInterrupt, what);
      /*verilator unroll_disable*/
      foreach (lines[i]) begin
        if (mode == 2 && count_reqs(lines[i], ReqWrClean, start) > 1) fail($sformatf("%s: two WR_CLEAN of one line", what));
        u_home.probe(lines[i], 1'b0);
        settle_all();
        snoop = snoop_since(lines[i], start);
        if (snoop >= 0 && seen_snoops[snoop].data && mode != 2) begin
          fail($sformatf("%s: line 0x%h answered a snoop with data, so it was left M by the aborted transaction", what,
                         lines[i]));
        end
        core_sees(lines[i], old_values[i], what, missed);
        peer_sees(1, lines[i], old_values[i], what);
      end
    end
  end
  finish_test();
endtask

// Design review DR8: a transactional load of an S line, then a store that upgrades it
task automatic share_line(line_t line, string what);
  u_peer0.load(dw_at(line, 0));
  settle_all();
  u_core.load(dw_at(line, 1));
  settle_all();
  if (seen_fills[$].line != line || seen_fills[$].state != MesiS) fail($sformatf("%s: setup: line 0x%h not granted S", what, line));
endtask

task automatic test_tx_dr8();
  line_t x;
  line_t others[$];
  line_data_t values[$];
  longint unsigned start;
  int control;
  int first;
  int unsigned reads;
  int unsigned uniques;
  longint unsigned total;
  string what;
  bit missed;
  tx_start();

  // the upgrade fills the S way: seven more read-set lines still fit, then a peer's write aborts
  what = "upgrade of a read-set line, peer write after the fill";
  x = set_line(9, 0);
  others.delete();
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) others.push_back(set_line(9, tag));
  share_line(x, what);
  values = '{golden_line(x)};
  start = cycle;
  control = seen_ctrl.size();
  uniques = u_home.unique_reads_of(x);
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.load(dw_at(x, 2));
  u_core.store(dw_at(x, 2), 8'h3c, 0, u_core.loads_accepted + 1);
  wait_core_quiet();
  while (u_home.unique_reads_of(x) == uniques) next_cycle();
  settle_all();
  /*verilator unroll_disable*/
  foreach (others[i]) u_core.load(dw_at(others[i], 0));
  settle_all();
  if (aborts_since(start) != 0) fail($sformatf("%s: the transaction aborted before the peer's write, so the line took two ways", what));
  u_peer1.store(dw_at(x, 6));
  wait_abort_raised(start, 400, what);
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseNontxConflict, what);
  if (u_home.unique_reads_of(x) != uniques + 1) fail($sformatf("%s: the store sent %0d RD_UNIQUE", what,
                                                             u_home.unique_reads_of(x) - uniques));
  core_sees(x, golden_line(x), what, missed);
  if (!missed) fail($sformatf("%s: the line still hit after the peer's write", what));

  // the peer's write reaches the core while the upgrade waits behind it
  what = "upgrade of a read-set line, peer write before the fill";
  x = set_line(9, 10);
  share_line(x, what);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.load(dw_at(x, 2));
  wait_core_quiet();
  u_home.hold_snoops = 1'b1;
  u_peer1.store(dw_at(x, 4));
  wait_snoop_queued(x, what);
  uniques = u_home.unique_reads_of(x);
  u_core.store(dw_at(x, 2));
  while (u_home.unique_reads_of(x) == uniques) next_cycle();
  idle_cycles(4);
  fire_snoops();
  wait_abort_raised(start, 400, what);
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseNontxConflict, what);
  check_abort_bound(snoop_since(x, start), first_abort_since(start), what);
  core_sees(x, golden_line(x), what, missed);
  peer_sees(0, x, golden_line(x), what);

  // one copy after a committed upgrade: eight lines of the set stay resident
  what = "committed upgrade";
  x = set_line(11, 0);
  others.delete();
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) others.push_back(set_line(11, tag));
  share_line(x, what);
  control = seen_ctrl.size();
  first = u_core.store_log.size();
  values = '{golden_line(x)};
  u_core.control(CtrlBegin);
  u_core.load(dw_at(x, 5));
  u_core.store(dw_at(x, 5), 8'hff, 0, u_core.loads_accepted + 1);
  u_core.control(CtrlCommit);
  settle_all();
  expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
  /*verilator unroll_disable*/
  foreach (others[i]) u_core.load(dw_at(others[i], 0));
  settle_all();
  total = u_home.dut_reads;
  /*verilator unroll_disable*/
  for (int round = 0; round < 2; round++) begin
    u_core.load(dw_at(x, 5));
    /*verilator unroll_disable*/
    foreach (others[i]) u_core.load(dw_at(others[i], 3));
    settle_all();
  end
  if (u_home.dut_reads != total) fail($sformatf("%s: eight lines of the set did not stay resident, so the line took two ways", what));
  peer_sees(1, x, with_stores(x, values[0], first), what);
  finish_test();
endtask

// second review, case 1: a late WB_ACK of a clean copy after the transaction ended
task automatic test_tx_late_wbclean_ack();
  line_t x;
  line_t y;
  line_data_t dirty_values[$];
  line_data_t expected;
  longint unsigned start;
  int control;
  int first;
  int unsigned uniques;
  string what;
  tx_start();

  // a plain store after the abort waits for the WB_ACK, and the line stays dirty
  what = "plain store behind a late WB_ACK";
  x = set_line(13, 0);
  make_dirty('{x}, dirty_values);
  start = cycle;
  control = seen_ctrl.size();
  hold_acks();
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 0));
  wait_req(x, ReqWrClean, start, what);
  idle_cycles(30);
  u_core.control(CtrlAbort, 8'h51);
  wait_ctrl_done(control + 2, what);
  expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h51, what);
  first = u_core.store_log.size();
  u_core.store(dw_at(x, 1), 8'h0f);
  idle_cycles(40);
  if (ack_seen(x, start)) fail($sformatf("%s: setup: the WB_ACK came early", what));
  release_acks();
  u_core.control(CtrlFence);
  settle_all();
  expected = with_stores(x, dirty_values[0], first);

  // eviction: the line must leave by WR_BACK with the plain store in it
  start = cycle;
  /*verilator unroll_disable*/
  for (int tag = 1; tag <= 12 && count_reqs(x, ReqWrBack, start) == 0; tag++) begin
    u_core.load(dw_at(set_line(13, tag), 0));
    settle_all();
  end
  if (count_reqs(x, ReqWrBack, start) == 0) fail($sformatf("%s: the line left the cache without a WR_BACK", what));
  same_line(x, u_home.l2_line(x), expected, {what, ", L2 after the eviction"});

  // the line is downgraded to S before the WB_ACK, and must stay S after it
  what = "SNP_SHARED before a late WB_ACK";
  y = set_line(14, 0);
  make_dirty('{y}, dirty_values);
  start = cycle;
  control = seen_ctrl.size();
  hold_acks();
  u_core.control(CtrlBegin);
  u_core.store(dw_at(y, 0));
  wait_req(y, ReqWrClean, start, what);
  idle_cycles(30);
  u_core.control(CtrlAbort, 8'h52);
  wait_ctrl_done(control + 2, what);
  u_peer0.load(dw_at(y, 0));
  while (snoop_since(y, start) < 0 || !seen_snoops[snoop_since(y, start)].answered) next_cycle();
  if (seen_snoops[snoop_since(y, start)].state != MesiS) fail($sformatf("%s: setup: the line was not downgraded to S", what));
  if (ack_seen(y, start)) fail($sformatf("%s: setup: the WB_ACK came before the downgrade", what));
  idle_cycles(20);
  release_acks();
  settle_all();
  idle_cycles(4);
  if (!ack_seen(y, seen_snoops[snoop_since(y, start)].answered_at)) begin
    fail($sformatf("%s: setup: no WB_ACK of the clean copy after the downgrade", what));
  end
  if (u_peer0.state_of(y) != MesiS) fail($sformatf("%s: setup: the peer does not hold S", what));
  uniques = u_home.unique_reads_of(y);
  first = u_core.store_log.size();
  u_core.store(dw_at(y, 2));
  u_core.control(CtrlFence);
  settle_all();
  if (u_home.unique_reads_of(y) != uniques + 1) begin
    fail($sformatf("%s: a store to the line sent no RD_UNIQUE, so the WB_ACK raised S to E while a peer held S", what));
  end
  if (u_peer0.state_of(y) != MesiI) fail($sformatf("%s: the peer kept its copy after the core's store", what));
  peer_sees(1, y, golden_line(y), what);
  finish_test();
endtask

// second review, case 2: a transactional load in C0 while SNP_INVAL of its line is in S1.
// Either the load takes the old value and the snoop aborts, or it misses, takes the new value
// and joins the read set with it.
task automatic test_tx_load_vs_inval();
  line_t x;
  line_data_t old_values[$];
  longint unsigned start;
  int control;
  int load;
  int snoop;
  int unsigned tag;
  longint s1_vs_c0;
  bit took_old;
  bit committed;
  bit in_c0;
  int aborted;
  logic [63:0] old_dw;
  logic [63:0] new_dw;
  line_data_t current;
  string what;
  tx_start();
  tag = 1;
  in_c0 = 1'b0;
  aborted = 0;
  /*verilator unroll_disable*/
  for (int later = 0; later < 2; later++) begin
    /*verilator unroll_disable*/
    for (int delay = -4; delay <= 4; delay++) begin
      tag++;
      what = $sformatf("load against SNP_INVAL, delay %0d%s", delay, (later != 0) ? ", later peer write" : "");
      x = set_line(15 + tag % 4, tag);
      make_exclusive('{x}, old_values);
      old_dw = old_values[0][64*3+:64];
      start = cycle;
      control = seen_ctrl.size();
      hold_abort_report(1'b1);
      u_core.control(CtrlBegin);
      wait_ctrl_done(control + 1, what);
      u_home.hold_snoops = 1'b1;
      u_peer1.store(dw_at(x, 3), 8'hff);
      wait_snoop_queued(x, what);
      next_cycle();
      if (delay < 0) begin
        fire_snoops();
        idle_cycles(-delay);
        u_core.load(dw_at(x, 3));
      end else begin
        u_core.load(dw_at(x, 3));
        idle_cycles(delay);
        fire_snoops();
      end
      wait_fabric_quiet(what);
      current = golden_line(x);
      new_dw = current[64*3+:64];
      load = latest_load(dw_at(x, 3));
      snoop = snoop_since(x, start);
      s1_vs_c0 = longint'(seen_snoops[snoop].at) + 1 - longint'(u_core.load_log[load].accepted);
      took_old = u_core.load_log[load].data == old_dw;
      if (!took_old && u_core.load_log[load].data != new_dw) begin
        fail($sformatf("%s: the load returned %h, neither the old %h nor the new %h", what, u_core.load_log[load].data,
                       old_dw, new_dw));
      end
      if (s1_vs_c0 == 0) in_c0 = 1'b1;
      if (later != 0) begin
        u_peer0.store(dw_at(x, 6));
        wait_fabric_quiet(what);
      end

      // a transaction that has seen its report presents no COMMIT
      committed = 1'b0;
      if (first_abort_since(start) < 0) begin
        u_core.control(CtrlCommit);
        wait_ctrl_done(control + 2, what);
        committed = seen_ctrl[control+1].rsp.status == StatusOk;
      end
      idle_cycles(8);
      hold_abort_report(1'b0);
      settle_all();
      info($sformatf("%s: S1 at C0 %0d, load took the %s value, %s", what, s1_vs_c0, took_old ? "old" : "new",
                     committed ? "committed" : "aborted"));
      if (committed) begin
        if (aborts_since(start) != 0) fail($sformatf("%s: an abort report followed a commit answered OK", what));
        if (took_old) fail($sformatf("%s: committed after reading the value that a later snoop invalidated", what));
        if (later != 0) fail($sformatf("%s: a peer's write to a line in the read set did not abort", what));
      end else begin
        aborted++;
        if (seen_ctrl.size() > control + 1) expect_ctrl(control + 1, CtrlCommit, StatusAborted, -1, CauseNontxConflict, 8'h00, what);
        expect_one_abort(start, CauseNontxConflict, what);
      end
    end
  end
  if (!in_c0) fail("scenario not reached: no load was in C0 while its snoop was in S1");
  finish_test();
endtask

// adl-sig read sets beyond the cache
task automatic need_sig_build();
  if (SigBuild == 0) fail("this test needs the adl-sig build");
endtask

// The lines are reloaded in order after the transaction, up to the first that misses. That one
// is the line the transaction's fills evicted, because its own refill may evict another.
task automatic evicted_after(line_t lines[$], output line_t gone[$]);
  int unsigned reads;
  gone.delete();
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    reads = u_home.reads_of(lines[i]);
    u_core.load(dw_at(lines[i], 7));
    settle_all();
    if (u_home.reads_of(lines[i]) != reads) begin
      gone.push_back(lines[i]);
      return;
    end
  end
endtask

task automatic fixed_latency();
  u_home.miss_latency_min = 30;
  u_home.miss_latency_max = 30;
endtask

// the R-only victim of a fill is dirty: WR_CLEAN, then a peer's write still aborts
task automatic test_tx_sig_dirty_r_victim();
  line_t lines[$];
  line_t extra;
  line_t victim;
  line_data_t dirty_values[$];
  longint unsigned start;
  int control;
  int clean_copies;
  string what;
  tx_registers_t after;
  need_sig_build();
  tx_start();
  what = "dirty read-set victim";
  /*verilator unroll_disable*/
  for (int tag = 0; tag < 8; tag++) lines.push_back(set_line(18, tag));
  extra = set_line(18, 8);
  make_dirty(lines, dirty_values);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.load(dw_at(lines[i], 4));
  u_core.load(dw_at(extra, 4), 8'hff, 0, u_core.loads_accepted + 8);
  settle_all();
  if (aborts_since(start) != 0) fail($sformatf("%s: evicting a read-set line aborted in adl-sig", what));
  clean_copies = 0;
  victim = '0;
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    if (count_reqs(lines[i], ReqWrBack, start) != 0) fail($sformatf("%s: a read-set line was written back with WR_BACK", what));
    if (count_reqs(lines[i], ReqWrClean, start) != 0) begin
      clean_copies++;
      victim = lines[i];
      same_line(victim, u_home.l2_line(victim), dirty_values[i], {what, ", L2 after WR_CLEAN"});
    end
  end
  if (clean_copies != 1) fail($sformatf("%s: %0d WR_CLEAN for one fill into a set of dirty read-set lines", what, clean_copies));
  if (u_home.holder(victim, AgentDut) != HoldOwned) fail($sformatf("%s: the directory dropped the core after WR_CLEAN", what));

  u_peer1.store(dw_at(victim, 2));
  wait_abort_raised(start, 400, what);
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseNontxConflict, what);
  check_abort_bound(snoop_since(victim, start), first_abort_since(start), what);
  read_tx_registers(after);
  if (after.last_line != 32'(victim)) fail($sformatf("%s: LAST_ABORT_LINE reads %08h for line 0x%h", what, after.last_line, victim));
  finish_test();
endtask

// A transaction reads nine lines of one set, so one R-only line leaves silently. The victim
// is found by a first run, and the run is repeated from reset with the same timing.
task automatic learn_victim(int unsigned set, output line_t victim, output line_t lines[$]);
  line_t gone[$];
  line_data_t values[$];
  int control;
  lines.delete();
  /*verilator unroll_disable*/
  for (int tag = 0; tag < 9; tag++) lines.push_back(set_line(set, tag));
  fixed_latency();
  apply_reset(4);
  wait_block_ready();
  gone = lines[0:7];
  make_exclusive(gone, values);
  control = seen_ctrl.size();
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.load(dw_at(lines[i], 4), 8'hff, 0, (i == 8) ? u_core.loads_accepted + 8 : 0);
  u_core.control(CtrlCommit);
  settle_all();
  expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, "victim learning run");
  evicted_after(lines, gone);
  if (gone.size() != 1) fail("setup: no line left the set in the learning run");
  victim = gone[0];
endtask

task automatic read_nine(line_t lines[$]);
  line_t unused[$];
  line_data_t values[$];
  fixed_latency();
  apply_reset(4);
  wait_block_ready();
  unused = lines[0:7];
  make_exclusive(unused, values);
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.load(dw_at(lines[i], 4), 8'hff, 0, (i == 8) ? u_core.loads_accepted + 8 : 0);
  settle_all();
endtask

task automatic confirm_victim(line_t lines[$], line_t victim, string what);
  line_t gone[$];
  evicted_after(lines, gone);
  if (gone.size() == 0 || gone[0] != victim) fail($sformatf("%s: setup: the repeated run evicted another line", what));
endtask

// the R-only victim is clean: a peer's read is answered S from the signature, a peer's write aborts
task automatic test_tx_sig_clean_r_victim();
  line_t lines[$];
  line_t victim;
  longint unsigned start;
  int control;
  int snoop;
  string what;
  need_sig_build();
  tx_start();
  what = "clean read-set victim";
  learn_victim(19, victim, lines);
  hold_abort_report(1'b1);
  control = seen_ctrl.size();
  start = cycle;
  read_nine(lines);
  control = seen_ctrl.size() - 1;
  if (aborts_since(start) != 0) fail($sformatf("%s: evicting a read-set line aborted in adl-sig", what));
  if (u_home.holder(victim, AgentDut) != HoldOwned) fail($sformatf("%s: setup: the directory does not list the core", what));

  u_peer0.load(dw_at(victim, 1));
  settle_all();
  snoop = snoop_since(victim, start);
  if (snoop < 0 || seen_snoops[snoop].op != SnpShared) fail($sformatf("%s: setup: the peer's read sent no SNP_SHARED", what));
  if (seen_snoops[snoop].state != MesiS || seen_snoops[snoop].data) begin
    fail($sformatf("%s: SNP_SHARED of an evicted read-set line answered %s with data %0d, expected S without data",
                   what, seen_snoops[snoop].state.name(), seen_snoops[snoop].data));
  end
  if (aborts_since(start) != 0) fail($sformatf("%s: a peer's read of an evicted read-set line aborted", what));

  u_peer1.store(dw_at(victim, 1));
  wait_abort_raised(start, 400, what);
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseNontxConflict, what);
  confirm_victim(lines, victim, what);
  finish_test();
endtask

// R-only evictions of several sets, clean and dirty, and the commit
task automatic test_tx_sig_evict_no_abort();
  line_t lines[$];
  line_t dirty[$];
  line_data_t values[$];
  longint unsigned start;
  int control;
  int clean_copies;
  tx_registers_t prior;
  tx_registers_t after;
  string what;
  need_sig_build();
  tx_start();
  what = "read set of 48 lines in four sets";
  /*verilator unroll_disable*/
  for (int set = 20; set < 24; set++) for (int tag = 0; tag < 12; tag++) lines.push_back(set_line(set, tag));
  /*verilator unroll_disable*/
  for (int set = 20; set < 24; set++) dirty.push_back(set_line(set, 0));
  make_dirty(dirty, values);
  read_tx_registers(prior);
  start = cycle;
  control = seen_ctrl.size();
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.load(dw_at(lines[i], i % 8), 8'hff, (i % 3 == 0) ? 1 : 0);
  u_core.store(dw_at(set_line(24, 0), 0));
  u_core.control(CtrlCommit);
  settle_all();
  expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
  if (aborts_since(start) != 0) fail($sformatf("%s: an abort report was raised", what));
  clean_copies = 0;
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    if (count_reqs(lines[i], ReqWrBack, start) != 0) fail($sformatf("%s: a read-set line left by WR_BACK", what));
    clean_copies += count_reqs(lines[i], ReqWrClean, start);
  end
  read_tx_registers(after);
  if (after.commits != prior.commits + 1) fail($sformatf("%s: COMMITS did not count the commit", what));
  info($sformatf("%s: %0d dirty read-set lines left by WR_CLEAN", what, clean_copies));
  /*verilator unroll_disable*/
  foreach (dirty[i]) peer_sees(1, dirty[i], values[i], what);
  finish_test();
endtask

// a snoop of an evicted read-set line: SNP_SHARED answered S without abort, SNP_INVAL aborts in bound
task automatic test_tx_sig_conflict();
  line_t lines[$];
  line_t victim;
  longint unsigned start;
  int control;
  int snoop;
  string what;
  tx_registers_t after;
  need_sig_build();
  tx_start();
  what = "SNP_INVAL of an evicted read-set line";
  learn_victim(25, victim, lines);
  hold_abort_report(1'b1);
  start = cycle;
  read_nine(lines);
  control = seen_ctrl.size() - 1;
  probe_and_expect(victim, 1'b0, MesiS, 1'b0, {what, ", SNP_SHARED first"});
  if (aborts_since(start) != 0) fail($sformatf("%s: SNP_SHARED of an evicted read-set line aborted", what));
  start = cycle;
  u_home.probe(victim, 1'b1);
  wait_abort_raised(start, 400, what);
  snoop = snoop_since(victim, start);
  if (seen_snoops[snoop].state != MesiI || seen_snoops[snoop].data) begin
    fail($sformatf("%s: answered %s with data %0d, expected I without data", what, seen_snoops[snoop].state.name(),
                   seen_snoops[snoop].data));
  end
  check_abort_bound(snoop, first_abort_since(start), what);
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseNontxConflict, what);
  read_tx_registers(after);
  if (after.last_line != 32'(victim)) fail($sformatf("%s: LAST_ABORT_LINE reads %08h for line 0x%h", what, after.last_line, victim));
  confirm_victim(lines, victim, what);
  finish_test();
endtask

// signature false positives: SNP_SHARED of lines never read is answered S on a hit
task automatic test_tx_sig_false_positive();
  line_t lines[$];
  line_t probes[$];
  longint unsigned start;
  int control;
  int snoop;
  int hits;
  int misses;
  int inserted;
  real estimate;
  string what;
  need_sig_build();
  tx_start();
  what = "signature false positives";
  /*verilator unroll_disable*/
  for (int set = 26; set < 30; set++) begin
    /*verilator unroll_disable*/
    for (int tag = 0; tag < 60; tag++) lines.push_back(set_line(set, 4096 * tag + urange(0, 4095)));
  end

  // Addresses are random, because the hashes are linear and a regular pattern of lines can
  // miss or hit the inserted ones systematically. The probed lines are loaded before the
  // transaction, so the directory still lists the core after the read set has evicted them
  // silently, and a real home node would snoop them.
  /*verilator unroll_disable*/
  for (int i = 0; i < 1000; i++) probes.push_back(set_line(26 + urange(0, 3), 32'h0020_0000 + urange(0, 32'h000f_ffff)));
  /*verilator unroll_disable*/
  foreach (probes[i]) u_core.load(dw_at(probes[i], 0));
  settle_all();
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.load(dw_at(lines[i], 0));
  settle_all();
  if (aborts_since(start) != 0) fail($sformatf("%s: the read set of %0d lines aborted", what, lines.size()));

  // no false negatives
  misses = 0;
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    u_home.probe(lines[i], 1'b0);
    settle_all();
    snoop = snoop_since(lines[i], start);
    if (snoop < 0 || seen_snoops[snoop].state != MesiS) misses++;
  end
  if (misses != 0) fail($sformatf("%s: %0d lines of the read set were answered I to SNP_SHARED", what, misses));

  hits = 0;
  /*verilator unroll_disable*/
  foreach (probes[i]) begin
    u_home.probe(probes[i], 1'b0);
    settle_all();
    snoop = snoop_since(probes[i], start);
    if (snoop < 0) fail($sformatf("%s: setup: no snoop of line 0x%h", what, probes[i]));
    if (seen_snoops[snoop].state == MesiS) hits++;
  end
  if (aborts_since(start) != 0) fail($sformatf("%s: SNP_SHARED aborted the transaction", what));
  u_core.control(CtrlCommit);
  wait_ctrl_done(control + 2, what);
  hold_abort_report(1'b0);
  settle_all();
  expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);

  // four banks of 512 bits, one hash each
  inserted = lines.size() - 32;
  estimate = (1.0 - $exp(-real'(inserted) / 512.0)) ** 4;
  info($sformatf("%s: %0d of %0d snoops to lines never read hit the signature (%0.4f), %0d lines evicted, estimate %0.4f",
                 what, hits, probes.size(), real'(hits) / real'(probes.size()), inserted, estimate));
  finish_test();
endtask

// an R-only line evicted as the signature clears, at commit and at an explicit abort
task automatic test_tx_sig_clear_race();
  line_t lines[$];
  line_t late;
  line_data_t values[$];
  longint unsigned start;
  longint unsigned read_at;
  int control;
  int unsigned latency;
  string what;
  need_sig_build();
  tx_start();
  /*verilator unroll_disable*/
  for (int ending = 0; ending < 2; ending++) begin
    /*verilator unroll_disable*/
    for (int trial = 0; trial < 16; trial++) begin
      what = $sformatf("fill around the %s, trial %0d", (ending != 0) ? "abort" : "commit", trial);
      lines.delete();
      /*verilator unroll_disable*/
      for (int tag = 0; tag < 8; tag++) lines.push_back(set_line(40 + trial % 8, 20 * (1 + ending + 2 * (trial / 8)) + tag));
      late = set_line(40 + trial % 8, 20 * (1 + ending + 2 * (trial / 8)) + 8);
      make_exclusive(lines, values);

      // plain miss into eight read-set lines
      latency = 90 + 2 * trial;
      u_home.miss_latency_min = latency;
      u_home.miss_latency_max = latency;
      u_core.load(dw_at(late, 0));
      while (u_home.reads_of(late) == 0) next_cycle();
      read_at = cycle;
      next_cycle();
      u_home.miss_latency_min = 20;
      u_home.miss_latency_max = 20;
      control = seen_ctrl.size();
      u_core.control(CtrlBegin);
      /*verilator unroll_disable*/
      foreach (lines[i]) u_core.load(dw_at(lines[i], 3));
      while (cycle < read_at + 100) next_cycle();
      if (ending != 0) u_core.control(CtrlAbort, 8'h60);
      else u_core.control(CtrlCommit);
      settle_all();
      if (ending != 0) expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h60, what);
      else expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
      info($sformatf("%s: fill %0d cycles after the read, transaction ended %0d cycles after it", what,
                     seen_fills[$].at - read_at, seen_ctrl[control+1].answered - read_at));

      // signature empty in the next transaction
      start = cycle;
      control = seen_ctrl.size();
      u_core.control(CtrlBegin);
      u_core.load(dw_at(set_line(50, trial + 16 * ending), 0));
      settle_all();
      /*verilator unroll_disable*/
      foreach (lines[i]) begin
        u_home.probe(lines[i], 1'b1);
        settle_all();
      end
      u_core.control(CtrlCommit);
      settle_all();
      expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, {what, ", next transaction"});
      if (aborts_since(start) != 0) fail($sformatf("%s: a line of the ended transaction aborted the next one", what));
    end
  end
  finish_test();
endtask

// A read-set line held in S is upgraded by a store of the same transaction and the fill comes
// back with an error. The S copy goes, the transaction aborts with CauseCapacity and the store
// never shows. With the COMMIT queued behind the store, the COMMIT waits for the store and is
// answered with the abort.
task automatic error_upgrade_case(line_t x, int unsigned read_dw, int unsigned store_dw, bit with_commit, string what);
  line_data_t old_value;
  longint unsigned start;
  longint unsigned failed_at;
  int control;
  int fill;
  int unsigned uniques;
  int waited;
  tx_registers_t prior;
  tx_registers_t after;
  logic [ApbDataWidth-1:0] errors_before;
  logic [ApbDataWidth-1:0] errors_after;
  bit missed;
  bit error;

  share_line(x, what);
  old_value = golden_line(x);
  read_tx_registers(prior);
  read_register(12'h054, errors_before);
  uniques = u_home.unique_reads_of(x);
  u_home.forced_errors.push_back(x);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.load(dw_at(x, read_dw));
  wait_core_quiet();
  if (latest_load(dw_at(x, read_dw)) < 0 || u_home.reads_of(x) != 1) begin
    fail($sformatf("%s: setup: the transactional load did not hit the S line", what));
  end
  u_core.store(dw_at(x, store_dw), 8'h3c);
  if (with_commit) u_core.control(CtrlCommit);
  wait_req(x, ReqRdUnique, start, what);
  fill = -1;
  waited = 0;
  while (fill < 0) begin
    fill = fill_of(x, start);
    if (fill < 0) next_cycle();
    if (++waited > 2000) fail($sformatf("%s: no fill for the RD_UNIQUE in 2000 cycles", what));
  end
  if (!seen_fills[fill].error) fail($sformatf("%s: setup: the upgrade fill carried no error", what));
  failed_at = seen_fills[fill].at;

  if (with_commit) begin
    expect_aborted_commit(start, control + 1, CauseCapacity, what);
  end else begin
    wait_abort_raised(failed_at, 1000, {what, " (1000 cycles after the errored fill, a testbench time-out)"});
    hold_abort_report(1'b0);
    settle_all();
    expect_one_abort(start, CauseCapacity, what);
    if (seen_ctrl.size() != control + 1) fail($sformatf("%s: a control operation of the aborted transaction was presented", what));
  end
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  if (seen_aborts[first_abort_since(start)].raised < failed_at) begin
    fail($sformatf("%s: the abort report rose in cycle %0d, before the errored fill in cycle %0d", what,
                   seen_aborts[first_abort_since(start)].raised, failed_at));
  end
  if (u_home.unique_reads_of(x) != uniques + 1) begin
    fail($sformatf("%s: %0d RD_UNIQUE for one store", what, u_home.unique_reads_of(x) - uniques));
  end

  read_tx_registers(after);
  read_register(12'h054, errors_after);
  if (!after.fill_error[0]) fail($sformatf("%s: FILL_ERROR not set", what));
  if (errors_after != errors_before + 1) fail($sformatf("%s: FILL_ERRORS went from %0d to %0d", what, errors_before,
                                                        errors_after));
  if (after.store_drops != prior.store_drops + 1) begin
    fail($sformatf("%s: STORE_DROPS went from %0d to %0d", what, prior.store_drops, after.store_drops));
  end
  if (after.aborts[CauseCapacity] != prior.aborts[CauseCapacity] + 1) fail($sformatf("%s: ABORTS_CAPACITY did not count it", what));
  if (after.last_abort[2:0] != CauseCapacity || after.last_abort[15:8] != 0) begin
    fail($sformatf("%s: LAST_ABORT reads %08h", what, after.last_abort));
  end
  if (after.status != 0) fail($sformatf("%s: STATUS reads %08h after the report", what, after.status));

  // the S copy is gone and the store never shows, here or at a peer
  core_sees(x, old_value, what, missed);
  if (!missed) fail($sformatf("%s: the S copy still hit after the errored upgrade", what));
  peer_sees(1, x, old_value, what);

  // the flag stays set until written
  read_tx_registers(after);
  if (!after.fill_error[0]) fail($sformatf("%s: FILL_ERROR did not stay set", what));
  u_apb.write(CsrFillError, 32'h1, error);
  if (error) fail($sformatf("%s: write-one-to-clear of FILL_ERROR raised PSLVERR", what));
  read_tx_registers(after);
  if (after.fill_error[0]) fail($sformatf("%s: FILL_ERROR did not clear", what));
endtask

task automatic test_tx_error_upgrade_r();
  tx_start();
  error_upgrade_case(set_line(23, 0), 4, 4, 1'b0, "errored upgrade of a read-set line, report");
  error_upgrade_case(set_line(23, 1), 1, 6, 1'b0, "errored upgrade of a read-set line, other doubleword");
  error_upgrade_case(set_line(24, 0), 2, 2, 1'b1, "errored upgrade of a read-set line, COMMIT waiting");
  finish_test();
endtask

// The upgrade of an S line is left open by an explicit abort, and the next transaction reads
// the S copy. The errored fill of that upgrade drops the copy from the directory, so the peer's
// write reaches no snoop and the read set must abort on the fill itself.
task automatic test_tx_error_upgrade_reread();
  line_t x;
  line_data_t old_value;
  line_data_t new_value;
  longint unsigned start;
  longint unsigned second;
  longint unsigned failed_at;
  int control;
  int slot;
  int fill;
  int first_load;
  int index;
  int waited;
  int unsigned reads;
  int unsigned uniques;
  adl_mesi_e peer_state;
  bit missed;
  string what;
  tx_start();
  what = "errored upgrade under a read of the next transaction";
  x = set_line(23, 2);
  share_line(x, what);
  old_value = golden_line(x);
  uniques = u_home.unique_reads_of(x);
  u_home.forced_errors.push_back(x);

  // upgrade held at the home node, store dropped by the abort
  u_home.miss_latency_min = 1_000_000;
  u_home.miss_latency_max = 1_000_000;
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 3), 8'hff);
  wait_req(x, ReqRdUnique, start, what);
  u_core.control(CtrlAbort, 8'h44);
  wait_ctrl_done(control + 2, what);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h44, what);
  if (fill_of(x, start) >= 0) fail($sformatf("%s: setup: the RD_UNIQUE was filled before the abort", what));

  // the next transaction reads the S copy
  second = cycle;
  reads = u_home.reads_of(x);
  first_load = u_core.load_log.size();
  u_core.control(CtrlBegin);
  u_core.load(dw_at(x, 5));
  waited = 0;
  while (u_core.load_log.size() == first_load) begin
    next_cycle();
    if (++waited > 2000) fail($sformatf("%s: the load of the S line was not answered in 2000 cycles", what));
  end
  wait_ctrl_done(control + 3, what);
  idle_cycles(8);
  expect_ctrl(control + 2, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  index = latest_load(dw_at(x, 5));
  if (index < first_load || u_core.load_log[index].error) fail($sformatf("%s: setup: the load of the S line was not answered", what));
  if (u_core.load_log[index].data != old_value[64*5+:64]) begin
    fail($sformatf("%s: the load of the S line returned %h, expected %h", what, u_core.load_log[index].data,
                   old_value[64*5+:64]));
  end
  if (u_home.reads_of(x) != reads) fail($sformatf("%s: setup: the load of the S line sent a read, so it did not hit", what));
  if (fill_of(x, start) >= 0) fail($sformatf("%s: setup: the RD_UNIQUE was filled before the load hit", what));
  if (count_reqs(x, ReqRdUnique, start) != 1) begin
    fail($sformatf("%s: setup: %0d RD_UNIQUE of the line, expected one open", what, count_reqs(x, ReqRdUnique, start)));
  end
  if (aborts_since(start) != 0) fail($sformatf("%s: setup: an abort report before the errored fill", what));

  // errored fill of the held upgrade
  slot = -1;
  /*verilator unroll_disable*/
  for (int s = 0; s < $size(u_home.slots); s++) begin
    if (u_home.slots[s].valid && u_home.slots[s].agent == AgentDut && u_home.slots[s].line == x) slot = s;
  end
  if (slot < 0) fail($sformatf("%s: setup: the home node holds no RD_UNIQUE of the line", what));
  u_home.miss_latency_min = 20;
  u_home.miss_latency_max = 60;
  u_home.slots[slot].ready_at = cycle;
  fill = -1;
  waited = 0;
  while (fill < 0) begin
    fill = fill_of(x, start);
    if (fill < 0) next_cycle();
    if (++waited > 2000) fail($sformatf("%s: no fill for the RD_UNIQUE in 2000 cycles", what));
  end
  if (!seen_fills[fill].error) fail($sformatf("%s: setup: the upgrade fill carried no error", what));
  if (u_home.holder(x, AgentDut) != HoldNone) fail($sformatf("%s: setup: the directory still lists the core after the errored fill", what));
  failed_at = seen_fills[fill].at;

  // the peer takes the line with no snoop of the core and writes C
  u_peer1.store(dw_at(x, 5));
  wait_fabric_quiet(what);
  new_value = golden_line(x);
  if (new_value == old_value) fail($sformatf("%s: setup: the peer store did not change the line", what));
  if (snoop_since(x, failed_at) >= 0) fail($sformatf("%s: setup: the peer write snooped the core", what));
  if (u_home.unique_reads_of(x) != uniques + 1) begin
    fail($sformatf("%s: %0d RD_UNIQUE of the line from the core, expected the upgrade only", what,
                   u_home.unique_reads_of(x) - uniques));
  end
  peer_state = u_peer1.state_of(x);
  if (peer_state != MesiM) fail($sformatf("%s: setup: peer 2 holds the line in %s after its store", what, peer_state.name()));

  // the read of the old value must not commit
  u_core.control(CtrlCommit);
  expect_aborted_commit(second, control + 3, CauseCapacity, what);
  if (seen_aborts[first_abort_since(second)].raised < failed_at) begin
    fail($sformatf("%s: the abort report rose in cycle %0d, before the errored fill in cycle %0d", what,
                   seen_aborts[first_abort_since(second)].raised, failed_at));
  end

  // the dropped copy misses and reads C
  core_sees(x, new_value, what, missed);
  if (!missed) fail($sformatf("%s: the S copy still hit after the errored upgrade", what));
  finish_test();
endtask

// The block is left with no REQ credit, so a clean copy cannot leave. The home node takes
// every REQ at once, so the reads that use up the credits complete.
task automatic use_up_req_credits(int unsigned first_tag, string what);
  int unsigned credits;
  longint unsigned reads;
  u_home.hold_req = 1'b1;
  idle_cycles(4);
  credits = u_home.req_avail;
  reads = u_home.dut_reads;
  /*verilator unroll_disable*/
  for (int unsigned i = 0; i < credits; i++) u_core.load(dw_at(set_line(30 + i, first_tag), 0));
  settle_all();
  if (u_home.dut_reads != reads + 64'(credits) || u_home.req_avail != 0) begin
    fail($sformatf("%s: setup: %0d REQ credits left with the pool held", what, u_home.req_avail));
  end
endtask

// The first transactional store to an M line asks for a clean copy, which cannot leave for lack
// of REQ credits. A snoop then takes the line, so the store and a load of the line miss and
// their read waits behind the copy. The explicit abort drops the copy and must let the read go
// without a WB_ACK. Variants: SNP_INVAL with a transactional load of the line, SNP_SHARED where
// the store's own upgrade waits.
task automatic test_tx_abort_releases_read();
  line_t x;
  line_data_t dirty_values[$];
  longint unsigned start;
  longint unsigned aborted;
  int control;
  int snoop;
  int first_load;
  int waited;
  bit inval;
  bit missed;
  string what;
  tx_start();
  /*verilator unroll_disable*/
  for (int variant = 0; variant < 2; variant++) begin
    inval = variant == 0;
    what = inval ? "read behind a dropped clean copy, SNP_INVAL" : "upgrade behind a dropped clean copy, SNP_SHARED";
    x = set_line(25, 20 + variant);
    make_dirty('{x}, dirty_values);
    use_up_req_credits(40 + variant, what);
    start = cycle;
    control = seen_ctrl.size();
    hold_abort_report(1'b1);
    u_core.control(CtrlBegin);
    u_core.store(dw_at(x, 0));
    wait_core_quiet();
    idle_cycles(40);
    if (count_reqs(x, ReqWrClean, start) != 0) fail($sformatf("%s: setup: the clean copy left with no REQ credit", what));

    u_home.probe(x, inval);
    wait_snoop_answered(x, start, what);
    idle_cycles(20);
    if (aborts_since(start) != 0) begin
      fail($sformatf("%s: setup: the snoop aborted the transaction, so no read waited for the copy", what));
    end
    snoop = snoop_since(x, start);
    if (!seen_snoops[snoop].data || seen_snoops[snoop].state != (inval ? MesiI : MesiS)) begin
      fail($sformatf("%s: the M line was answered %s with data %0d, expected %s with data", what,
                     seen_snoops[snoop].state.name(), seen_snoops[snoop].data, inval ? "I" : "S"));
    end
    first_load = u_core.load_log.size();
    if (inval) u_core.load(dw_at(x, 5));
    while (!u_core.all_accepted()) next_cycle();
    idle_cycles(40);
    if (inval && u_core.outstanding_count() == 0) fail($sformatf("%s: setup: the load of the line was answered before the abort", what));

    u_core.control(CtrlAbort, 8'h6a);
    wait_ctrl_done(control + 2, what);
    expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h6a, what);
    aborted = cycle;

    // a plain access of the line joins the held read before the credits return
    if (inval) u_core.load(dw_at(x, 6));
    else u_core.store(dw_at(x, 3), 8'h81);
    idle_cycles(20);
    u_home.hold_req = 1'b0;
    waited = 0;
    while (u_core.outstanding_count() != 0 || u_core.load_queue.size() != 0) begin
      next_cycle();
      if (++waited > 3000) begin
        fail($sformatf("%s: %0d loads of the line still unanswered 3000 cycles after the REQ credits returned (testbench time-out)",
                       what, u_core.outstanding_count()));
      end
    end
    u_core.control(CtrlFence);
    settle_all();
    hold_abort_report(1'b0);

    if (count_reqs(x, ReqWrClean, start) != 0) begin
      fail($sformatf("%s: the clean copy was sent after the abort that had to drop it", what));
    end
    if (ack_seen(x, start)) fail($sformatf("%s: a WB_ACK of the line after the dropped copy", what));
    if (count_reqs(x, ReqRdShared, aborted) + count_reqs(x, ReqRdUnique, aborted) == 0) begin
      fail($sformatf("%s: no read of the line was sent after the abort", what));
    end
    if (aborts_since(start) != 0) fail($sformatf("%s: an abort report besides the explicit abort", what));
    /*verilator unroll_disable*/
    for (int i = first_load; i < u_core.load_log.size(); i++) begin
      if (u_core.load_log[i].error) fail($sformatf("%s: a load of the line answered with error", what));
    end
    if (inval) begin
      core_sees(x, dirty_values[0], what, missed);
      peer_sees(1, x, dirty_values[0], what);
    end else begin
      peer_sees(1, x, golden_line(x), what);
    end
  end
  finish_test();
endtask

// A transactional load hit of a resident line A against an abort. Sources: 0 SNP_INVAL of the
// read-set line B, 1 a one-cycle irq_i pulse, 2 CtrlAbort. A negative delay issues the load that
// many cycles after the source, a positive one before it. Variant bit 0 sends SNP_SHARED to A
// ahead of the SNP_INVAL in the next transaction. Variant bit 1 holds the abort report, or the
// next BEGIN after CtrlAbort, for 12 cycles, where otherwise the next BEGIN follows at once. With
// reread set the next transaction loads A itself, so the SNP_INVAL must abort it.
typedef enum int {
  TouchUnseen,
  TouchEarlier,
  TouchBefore,
  TouchAbortCycle,
  TouchAborted,
  TouchIdle,
  TouchDelayed
} touch_place_e;

task automatic abort_touch_trial(int source, int delay, int variant, bit reread, int unsigned tag, string what,
                           output touch_place_e place);
  line_t a;
  line_t b;
  line_t c;
  line_data_t values[$];
  logic [63:0] a_dw;
  logic [7:0] code;
  longint unsigned start;
  longint unsigned from;
  longint abort_at;
  longint read_at;
  longint taken_at;
  int control;
  int next;
  int reports;
  int first_load;
  int load;
  int snoop;
  int abort;
  int load_step;
  int event_step;
  int last_step;
  int waited;
  bit shared_first;
  bit at_once;
  string timing;
  string report;
  adl_cause_e cause;

  abort = -1;
  snoop = -1;
  a = set_line(5, tag);
  b = set_line(9, tag);
  c = set_line(13, tag);
  make_exclusive('{a, b, c}, values);
  a_dw = values[0][64*2+:64];
  shared_first = variant[0];
  at_once = !variant[1];
  code = 8'(32'h40 + tag);
  cause = (source == 0) ? CauseNontxConflict : (source == 1) ? CauseInterrupt : CauseExplicit;

  // B in the read set
  start = cycle;
  control = seen_ctrl.size();
  reports = seen_aborts.size();
  first_load = u_core.load_log.size();
  hold_abort_report(!at_once);
  u_core.control(CtrlBegin);
  u_core.load(dw_at(b, 1));
  wait_core_quiet();
  idle_cycles(16);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  if (source == 0) arm_probe(b, 1'b1, what);
  next_cycle();

  // load of A against the source
  load_step = (delay < 0) ? -delay : 0;
  event_step = (delay < 0) ? 0 : delay;
  last_step = (load_step > event_step) ? load_step : event_step + 1;
  /*verilator unroll_disable*/
  for (int step = 0; step <= last_step; step++) begin
    if (step == load_step) u_core.load(dw_at(a, 2));
    if (step == event_step) begin
      case (source)
        0: fire_snoops();
        1: drive_irq(1'b1);
        default: begin
          u_core.control(CtrlAbort, code);
          if (at_once) u_core.control(CtrlBegin);
        end
      endcase
    end
    if (source == 1 && step == event_step + 1) drive_irq(1'b0);
    next_cycle();
  end

  // end of the aborted transaction
  if (source == 2) begin
    wait_ctrl_done(control + 2, what);
    expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, code, what);
    abort_at = longint'(seen_ctrl[control+1].accepted);
    taken_at = abort_at;
    if (!at_once) begin
      idle_cycles(12);
      u_core.control(CtrlBegin);
    end
    u_core.load(dw_at(c, 4));
    next = control + 2;
  end else begin
    wait_abort_raised(start, 40, what);
    abort = first_abort_since(start);
    if (source == 0) begin
      snoop = snoop_since(b, start);
      abort_at = longint'(seen_snoops[snoop].at) + 2;
    end else begin
      if (seen_irq_rise < start) fail($sformatf("%s: setup: irq_i did not rise", what));
      abort_at = longint'(seen_irq_rise) + 1;
    end
    if (at_once) begin
      u_core.control(CtrlBegin);
      u_core.load(dw_at(c, 4));
    end else begin
      idle_cycles(12);
      if (!seen_abort_open) fail($sformatf("%s: the abort report was not held until accepted", what));
      hold_abort_report(1'b0);
      settle_all();
      u_core.control(CtrlBegin);
      u_core.load(dw_at(c, 4));
    end
    next = control + 1;
  end
  waited = 0;
  while (!u_core.all_accepted() || u_core.outstanding_count() != 0) begin
    next_cycle();
    if (++waited > 2000) fail($sformatf("%s: the next transaction's BEGIN and load did not complete", what));
  end
  hold_abort_report(1'b0);
  expect_ctrl(next, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);

  // the aborted transaction
  if (source == 2) begin
    if (seen_aborts.size() != reports) fail($sformatf("%s: an abort report after an explicit abort", what));
  end else begin
    if (seen_aborts.size() != reports + 1) fail($sformatf("%s: %0d abort reports, expected one", what, seen_aborts.size() - reports));
    if (seen_aborts[abort].cause != cause) begin
      fail($sformatf("%s: abort report with %s, expected %s", what, seen_aborts[abort].cause.name(), cause.name()));
    end
    if (!seen_aborts[abort].done) fail($sformatf("%s: the abort report was not accepted", what));
    taken_at = longint'(seen_aborts[abort].accepted);
    if (source == 0) begin
      check_abort_bound(snoop, abort, what);
      if (!seen_snoops[snoop].answered || seen_snoops[snoop].state != MesiI || seen_snoops[snoop].data) begin
        fail($sformatf("%s: SNP_INVAL of the E line in the read set answered %s with data %0d, expected I without data",
                       what, seen_snoops[snoop].state.name(), seen_snoops[snoop].data));
      end
    end
  end

  // where the load of A read its row
  load = latest_load(dw_at(a, 2), first_load);

  // A hit that wins its way is answered three cycles after acceptance and reads its row in C1,
  // the cycle after acceptance. A slower answer leaves the read cycle open, so it is not placed.
  place = TouchUnseen;
  timing = "load of A not presented";
  if (load >= 0) begin
    if (u_core.load_log[load].error) fail($sformatf("%s: the load of A was answered with error", what));
    if (u_core.load_log[load].data != a_dw) begin
      fail($sformatf("%s: the load of A returned %h, expected %h", what, u_core.load_log[load].data, a_dw));
    end
    read_at = longint'(u_core.load_log[load].accepted) + 1;
    if (u_core.load_log[load].answered != u_core.load_log[load].accepted + 3) place = TouchDelayed;
    else if (read_at < abort_at - 1) place = TouchEarlier;
    else if (read_at == abort_at - 1) place = TouchBefore;
    else if (read_at == abort_at) place = TouchAbortCycle;
    else if (source != 2 && read_at <= taken_at) place = TouchAborted;
    else place = TouchIdle;
    timing = $sformatf("load of A accepted at %0d and answered at %0d", longint'(u_core.load_log[load].accepted) - abort_at,
                       longint'(u_core.load_log[load].answered) - abort_at);
  end
  report = "";
  if (source != 2) begin
    report = $sformatf(", report raised at %0d and taken at %0d", longint'(seen_aborts[abort].raised) - abort_at,
                       taken_at - abort_at);
  end
  info($sformatf("%s: cycles from the abort cycle%s, %s, next BEGIN accepted at %0d: %s", what, report, timing,
                 longint'(seen_ctrl[next].accepted) - abort_at, place.name()));

  // the next transaction does not access A unless told to
  from = cycle;
  if (reread) begin
    u_core.load(dw_at(a, 6));
    while (!u_core.all_accepted() || u_core.outstanding_count() != 0) next_cycle();
  end
  if (shared_first) begin
    u_home.probe(a, 1'b0);
    wait_snoop_answered(a, from, what);
    snoop = snoop_since(a, from);
    if (seen_snoops[snoop].op != SnpShared || seen_snoops[snoop].state != MesiS || seen_snoops[snoop].data) begin
      fail($sformatf("%s: SNP_SHARED of the E line A answered %s with data %0d, expected S without data", what,
                     seen_snoops[snoop].state.name(), seen_snoops[snoop].data));
    end
    idle_cycles(8);
    if (seen_aborts.size() != reports + ((source == 2) ? 0 : 1)) begin
      fail($sformatf("%s: SNP_SHARED of A aborted the next transaction", what));
    end
    from = cycle;
  end
  u_home.probe(a, 1'b1);
  wait_snoop_answered(a, from, what);
  snoop = snoop_since(a, from);
  if (seen_snoops[snoop].op != SnpInval || seen_snoops[snoop].state != MesiI || seen_snoops[snoop].data) begin
    fail($sformatf("%s: SNP_INVAL of A answered %s with data %0d, expected I without data", what,
                   seen_snoops[snoop].state.name(), seen_snoops[snoop].data));
  end
  idle_cycles(8);
  reports = reports + ((source == 2) ? 0 : 1);
  if (reread) begin
    if (seen_aborts.size() != reports + 1) begin
      fail($sformatf("%s: SNP_INVAL of A, read by the next transaction, gave %0d abort reports, expected one", what,
                     seen_aborts.size() - reports));
    end
    if (seen_aborts[reports].cause != CauseNontxConflict) begin
      fail($sformatf("%s: the next transaction aborted with %s, expected CauseNontxConflict", what,
                     seen_aborts[reports].cause.name()));
    end
    check_abort_bound(snoop, reports, what);
    settle_all();
  end else begin
    if (seen_aborts.size() != reports) begin
      fail($sformatf("%s: SNP_INVAL of A, last read by the aborted transaction, aborted the next one with %s", what,
                     seen_aborts[reports].cause.name()));
    end
    u_core.control(CtrlCommit);
    settle_all();
    expect_ctrl(next + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
    if (seen_aborts.size() != reports) fail($sformatf("%s: an abort report followed the commit", what));
  end
endtask

// control: A read well before the abort, so its snoop must abort the same transaction
task automatic touch_same_control(int unsigned tag, string what);
  line_t a;
  line_t b;
  line_data_t values[$];
  longint unsigned start;
  int control;
  int load;
  int snoop;
  tx_registers_t after;
  a = set_line(5, tag);
  b = set_line(9, tag);
  make_exclusive('{a, b}, values);
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.load(dw_at(b, 1));
  u_core.load(dw_at(a, 2));
  wait_core_quiet();
  idle_cycles(20);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  load = latest_load(dw_at(a, 2));
  if (load < 0 || u_core.load_log[load].error || u_core.load_log[load].data != values[0][64*2+:64]) begin
    fail($sformatf("%s: the load of A was not answered with its value", what));
  end
  u_home.probe(a, 1'b1);
  wait_abort_raised(start, 40, what);
  wait_snoop_answered(a, start, what);
  snoop = snoop_since(a, start);
  expect_one_abort(start, CauseNontxConflict, what);
  check_abort_bound(snoop, first_abort_since(start), what);
  if (seen_snoops[snoop].state != MesiI || seen_snoops[snoop].data) begin
    fail($sformatf("%s: SNP_INVAL of A in the read set answered %s with data %0d, expected I without data", what,
                   seen_snoops[snoop].state.name(), seen_snoops[snoop].data));
  end
  hold_abort_report(1'b0);
  settle_all();
  read_tx_registers(after);
  if (after.last_line != 32'(a) || after.last_line_high[5:0] != 6'(a >> 32)) begin
    fail($sformatf("%s: LAST_ABORT_LINE reads %08h %08h for line 0x%h", what, after.last_line_high, after.last_line, a));
  end
  info($sformatf("%s: aborted %0d cycles after the snoop", what,
                 seen_aborts[first_abort_since(start)].raised - seen_snoops[snoop].at));
endtask

// A load touch reported after the gang clear of an abort must leave no R behind. The read of a
// resident line A is swept from before the abort cycle into ABORTED, then a snoop of A must not
// abort the next transaction.
task automatic test_tx_abort_load_touch();
  touch_place_e place;
  int counts[3][7];
  string kind;
  string held;
  int unsigned tag;
  int first_delay;
  int last_delay;
  string names[3];
  string what;
  names = '{"SNP_INVAL of B", "irq_i", "CtrlAbort"};
  tx_start();
  tag = 1;
  /*verilator unroll_disable*/
  for (int source = 0; source < 3; source++) begin
    /*verilator unroll_disable*/
    for (int p = 0; p < 7; p++) counts[source][p] = 0;

    // controls
    tag++;
    touch_same_control(tag, $sformatf("%s sweep, control: A read well before, SNP_INVAL of A", names[source]));
    tag++;
    abort_touch_trial(source, 20, 0, 1'b1, tag,
                $sformatf("%s sweep, control: next transaction reads A, load 20 cycles before the source", names[source]),
                place);

    // CtrlAbort waits for the load's acceptance, so it cannot precede the load. The core presents
    // nothing once it has seen the report, so no read falls later than two cycles after the abort.
    first_delay = (source == 2) ? 0 : (source == 0) ? -3 : -2;
    last_delay = (source == 0) ? 3 : 4;
    /*verilator unroll_disable*/
    for (int delay = first_delay; delay <= last_delay; delay++) begin
      /*verilator unroll_disable*/
      for (int variant = 0; variant < 4; variant++) begin
        tag++;
        kind = variant[0] ? "SNP_SHARED then SNP_INVAL of A" : "SNP_INVAL of A";
        held = variant[1] ? "held" : "taken at once";
        what = $sformatf("%s, delay %0d, %s, report %s", names[source], delay, kind, held);
        abort_touch_trial(source, delay, variant, 1'b0, tag, what, place);
        counts[source][int'(place)]++;
      end
    end
    info($sformatf({"%s: load read earlier %0d, in the cycle before the abort %0d, in the abort cycle %0d, in ABORTED %0d,",
                    " after %0d, not presented %0d, answered late %0d"},
                   names[source], counts[source][int'(TouchEarlier)], counts[source][int'(TouchBefore)],
                   counts[source][int'(TouchAbortCycle)], counts[source][int'(TouchAborted)], counts[source][int'(TouchIdle)],
                   counts[source][int'(TouchUnseen)], counts[source][int'(TouchDelayed)]));
  end
  /*verilator unroll_disable*/
  for (int source = 0; source < 3; source++) begin
    if (counts[source][int'(TouchBefore)] == 0 || counts[source][int'(TouchAbortCycle)] == 0 ||
        (source != 2 && counts[source][int'(TouchAborted)] == 0)) begin
      fail($sformatf("scenario not reached: %s gave %0d reads in the cycle before the abort, %0d in the abort cycle, %0d in ABORTED",
                     names[source], counts[source][int'(TouchBefore)], counts[source][int'(TouchAbortCycle)],
                     counts[source][int'(TouchAborted)]));
    end
  end
  finish_test();
endtask

`ADL_TEST(tx_error_upgrade_r, test_tx_error_upgrade_r())
`ADL_TEST(tx_abort_releases_read, test_tx_abort_releases_read())
`ADL_TEST(tx_error_upgrade_reread, test_tx_error_upgrade_reread())
`ADL_TEST(tx_snoop_commit_cycle, test_tx_snoop_commit_cycle())
`ADL_TEST(tx_fill_after_abort, test_tx_fill_after_abort())
`ADL_TEST(tx_snoop_clean_wb, test_tx_snoop_clean_wb())
`ADL_TEST(tx_interrupt, test_tx_interrupt())
`ADL_TEST(tx_dr1, test_tx_dr1())
`ADL_TEST(tx_dr2, test_tx_dr2())
`ADL_TEST(tx_dr3, test_tx_dr3())
`ADL_TEST(tx_dr4, test_tx_dr4())
`ADL_TEST(tx_dr5, test_tx_dr5())
`ADL_TEST(tx_dr8, test_tx_dr8())
`ADL_TEST(tx_nesting, test_tx_nesting())
`ADL_TEST(tx_explicit_abort, test_tx_explicit_abort())
`ADL_TEST(tx_capacity_abort, test_tx_capacity_abort())
`ADL_TEST(tx_aborted_stale, test_tx_aborted_stale())
`ADL_TEST(tx_begin_commit_race, test_tx_begin_commit_race())
`ADL_TEST(tx_late_wbclean_ack, test_tx_late_wbclean_ack())
`ADL_TEST(tx_load_vs_inval, test_tx_load_vs_inval())
`ADL_TEST(tx_sig_dirty_r_victim, test_tx_sig_dirty_r_victim())
`ADL_TEST(tx_sig_clean_r_victim, test_tx_sig_clean_r_victim())
`ADL_TEST(tx_fill_error_store, test_tx_fill_error_store())
`ADL_TEST(tx_sig_evict_no_abort, test_tx_sig_evict_no_abort())
`ADL_TEST(tx_sig_conflict, test_tx_sig_conflict())
`ADL_TEST(tx_sig_false_positive, test_tx_sig_false_positive())
`ADL_TEST(tx_sig_clear_race, test_tx_sig_clear_race())
`ADL_TEST(tx_abort_load_touch, test_tx_abort_load_touch())
