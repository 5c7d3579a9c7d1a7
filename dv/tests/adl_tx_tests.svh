`include "adl_tx_directed.svh"

// regions of the random transactional mix, in lines
localparam int unsigned MixHotBase = 32'h0001_0000;
localparam int unsigned MixHotLines = 256;
localparam int unsigned MixSharedBase = 32'h0002_0000;
localparam int unsigned MixSharedLines = 16;
localparam int unsigned MixColdBase = 32'h0004_0000;
localparam int unsigned MixColdLines = 16384;
localparam int unsigned MixSetBase = 32'h0006_0000;
localparam int unsigned MixSetTags = 16;
localparam int unsigned TxTestBase = 32'h0008_0000;

typedef struct {
  int unsigned load_permille;
  int unsigned shared_permille;
  int unsigned cold_permille;
  int unsigned tx_share_permille;
  int unsigned tx_runs_min;
  int unsigned tx_runs_max;
  int unsigned nest_permille;
  int unsigned abort_permille;
  int unsigned deep_permille;
  int unsigned fence_permille;
  int unsigned set_permille;
} mix_t;

// the mix of the verification plan
localparam mix_t PlanMix = '{
    load_permille: 600,
    shared_permille: 30,
    cold_permille: 20,
    tx_share_permille: 400,
    tx_runs_min: 2,
    tx_runs_max: 8,
    nest_permille: 100,
    abort_permille: 50,
    deep_permille: 0,
    fence_permille: 0,
    set_permille: 0
};

mix_t        mix = PlanMix;
int unsigned mix_left = 0;
int unsigned mix_done = 0;
bit          mix_nested = 1'b0;
int unsigned mix_nest_first = 0;
int unsigned mix_nest_last = 0;
bit          mix_abort = 1'b0;
int          mix_set = -1;
longint unsigned mix_runs = 0;
longint unsigned mix_tx_runs = 0;

// home-node snoops aimed at the running transaction's lines, per cycle
int unsigned     aim_permille = 0;
longint unsigned aimed = 0;

function automatic line_t mix_line(int unsigned base, int unsigned index);
  return line_t'(base) + line_t'(index);
endfunction

// 80% full doublewords, else one aligned field of 1, 2 or 4 bytes
function automatic logic [7:0] mix_be();
  int unsigned size;
  if (chance(800)) return 8'hff;
  size = 1 << urange(0, 2);
  return 8'(((1 << size) - 1) << (size * urange(0, 8 / size - 1)));
endfunction

// Chance per run outside a transaction to start one, so that the given share of runs lies
// in transactions of the given mean length.
function automatic int unsigned mix_start_permille();
  real share;
  real length;
  share = real'(mix.tx_share_permille) / 1000.0;
  length = real'(mix.tx_runs_min + mix.tx_runs_max) / 2.0;
  return int'(1000.0 * share / (length - share * (length - 1.0)));
endfunction

// one run: 1 to 4 doublewords of one line, all loads or all stores, one per cycle after a gap
function automatic void mix_issue_run();
  bit is_load;
  int unsigned length;
  int unsigned first;
  int unsigned gap;
  int unsigned region;
  line_t line;
  is_load = chance(mix.load_permille);
  length = urange(1, 4);
  region = urange(0, 999);
  if (mix_left != 0 && mix_set >= 0) line = mix_line(MixSetBase, mix_set + NumSets * urange(0, MixSetTags - 1));
  else if (region < mix.shared_permille) line = mix_line(MixSharedBase, urange(0, MixSharedLines - 1));
  else if (region < mix.shared_permille + mix.cold_permille) line = mix_line(MixColdBase, urange(0, MixColdLines - 1));
  else line = mix_line(MixHotBase, urange(0, MixHotLines - 1));
  first = urange(0, 8 - length);
  gap = urange(0, 3);
  for (int unsigned i = 0; i < length; i++) begin
    if (is_load) u_core.load(dw_at(line, first + i), mix_be(), (i == 0) ? gap : 0, 0, 0, i == 0);
    else u_core.store(dw_at(line, first + i), mix_be(), (i == 0) ? gap : 0, 0, 0, i == 0);
  end
  mix_runs++;
endfunction

// the next run, with the transaction boundaries around it
function automatic void mix_next();
  if (mix_left == 0 && chance(mix_start_permille())) begin
    mix_left = urange(mix.tx_runs_min, mix.tx_runs_max);
    mix_done = 0;
    mix_nested = chance(mix.nest_permille);
    mix_nest_first = urange(0, mix_left - 1);
    mix_nest_last = urange(mix_nest_first, mix_left - 1);
    mix_abort = chance(mix.abort_permille);
    // some transactions put all their lines into one set, more than it has ways
    mix_set = (mix.set_permille != 0 && chance(mix.set_permille)) ? int'(urange(0, NumSets - 1)) : -1;
    if (mix_set >= 0) mix_left = urange(8, 16);
    void'(u_core.tx_begin());
    if (mix.deep_permille != 0 && chance(mix.deep_permille)) begin
      for (int d = 1; d < MaxDepth; d++) u_core.control(CtrlBegin);
      if (chance(500)) begin
        // one more BEGIN aborts with CauseNesting and ends the transaction
        u_core.control(CtrlBegin);
        mix_left = 0;
      end else begin
        for (int d = 1; d < MaxDepth; d++) u_core.control(CtrlCommit);
      end
    end
  end
  if (mix_left != 0 && mix_nested && mix_done == mix_nest_first) u_core.control(CtrlBegin);
  if (mix_left != 0 && mix.fence_permille != 0 && chance(mix.fence_permille)) u_core.control(CtrlFence);
  mix_issue_run();
  if (mix_left != 0) begin
    mix_tx_runs++;
    if (mix_nested && mix_done == mix_nest_last) u_core.control(CtrlCommit);
    mix_done++;
    if (mix_done == mix_left) begin
      if (mix_abort) u_core.tx_abort(8'(urange(1, 255)));
      else u_core.tx_commit();
      mix_left = 0;
    end
  end else if (mix.fence_permille != 0 && chance(mix.fence_permille)) begin
    u_core.control(CtrlFence);
  end
endfunction

function automatic void mix_close();
  if (mix_left == 0) return;
  if (mix_nested && mix_done > mix_nest_first && mix_done <= mix_nest_last) u_core.control(CtrlCommit);
  u_core.tx_commit();
  mix_left = 0;
endfunction

// A snoop of a line the running transaction touched, also while its outermost commit waits, so
// that snoops meet the commit cycles.
function automatic void aim_snoop();
  line_t lines[$];
  if (tb_model_pkg::tx_state != CoreActive || !chance(aim_permille)) return;
  foreach (tb_model_pkg::tx_touched[l]) lines.push_back(l);
  if (lines.size() == 0) return;
  u_home.probe_directory(lines[urange(0, lines.size() - 1)], chance(600), chance(500));
  aimed++;
endfunction

// keeps a few runs queued ahead of the core for the given number of cycles
task automatic mix_traffic(longint unsigned cycles);
  longint unsigned stop;
  stop = cycle + cycles;
  while (cycle < stop) begin
    while (u_core.load_queue.size() + u_core.store_queue.size() < 12 && u_core.ctrl_queue.size() < 8) mix_next();
    if (aim_permille != 0) aim_snoop();
    @(posedge clk);
  end
  mix_close();
endtask

task automatic tx_csr_read(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data);
  bit error;
  u_apb.read(address, data, error);
  if (error) fail($sformatf("read of register 0x%03h raised PSLVERR", address));
endtask

task automatic tx_csr_expect(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] expected, string name);
  logic [ApbDataWidth-1:0] data;
  tx_csr_read(address, data);
  if (data != expected) fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, data, expected));
endtask

function automatic logic [ApbAddrWidth-1:0] aborts_register(adl_cause_e cause);
  return CsrAbortsFirst + ApbAddrWidth'(4 * (int'(cause) - 1));
endfunction

// the counters of commits and aborts per cause against the testbench's own count since reset
task automatic tx_check_counters(string when);
  tx_csr_expect(CsrCommits, ApbDataWidth'(tb_model_pkg::tx_commits), {"COMMITS ", when});
  for (int c = 1; c < NumCauses; c++) begin
    tx_csr_expect(aborts_register(adl_cause_e'(c)), ApbDataWidth'(tb_model_pkg::tx_aborts[c]),
                  $sformatf("ABORTS_%s %s", adl_cause_e'(c), when));
  end
endtask

task automatic tx_expect_end(tx_record_t record, tx_outcome_e outcome, adl_cause_e cause, string what);
  if (record.outcome != outcome || record.cause != cause) begin
    fail($sformatf("%s: transaction %0d ended %s %s, expected %s %s", what, record.id, record.outcome.name(),
                   record.cause.name(), outcome.name(), cause.name()));
  end
endtask

function automatic line_t tx_test_line(int unsigned set, int unsigned tag = 0);
  int unsigned index;
  index = tag * NumSets + set;
  return line_t'(TxTestBase) + line_t'(index);
endfunction

// Share of non-transactional (IDLE) cycles with the gated clock off. The testbench counts a cycle
// as transactional from the BEGIN response to the cycle before the response that ends the
// transaction, or to the acceptance of its abort report. GATED_CYCLES does not say which of
// them were enabled, so the figure is bounded: the clock is taken as enabled in every ACTIVE and
// COMMIT cycle, except the up to four cycles before each abort report that may already be
// ABORTED (low bound, used for the verdict), or in every transactional cycle (high bound).
task automatic gate_figure(string name, longint unsigned gated, longint unsigned cycles, longint unsigned active,
                           longint unsigned aborted, longint unsigned async_aborts, bit judge);
  longint unsigned enabled_low;
  longint unsigned idle;
  real share_low;
  real share_high;
  enabled_low = active > 4 * async_aborts ? active - 4 * async_aborts : 0;
  idle = cycles - active - aborted;
  if (gated < enabled_low) begin
    fail($sformatf("GATED_CYCLES %0d is below the %0d cycles seen in ACTIVE or COMMIT, so the gate figure cannot be formed",
                   gated, enabled_low));
  end
  share_low = 1.0 - real'(gated - enabled_low) / real'(idle);
  share_high = (gated >= active + aborted) ? 1.0 - real'(gated - active - aborted) / real'(idle) : 1.0;
  info($sformatf({"%s: CYCLES %0d GATED_CYCLES %0d, ACTIVE or COMMIT %0d, ABORTED %0d (%0d asynchronous aborts),",
                  " gate off in %0.4f to %0.4f of the %0d IDLE cycles"}, name, cycles, gated, active, aborted,
                 async_aborts, share_low, share_high, idle));
  if (judge) measure("gate_off_share_non_tx", share_low, 0.95, 1'b1);
endtask

// ---------------------------------------------------------------------------------------------

// the core BFM and the model on the basic cases: commit, explicit abort, nesting, IDLE errors,
// conflicts of both kinds and an interrupt
task automatic test_tx_model_smoke();
  line_t a;
  line_t b;
  line_t c;
  line_t d;
  int unsigned txn;
  tx_record_t record;
  a = tx_test_line(1);
  b = tx_test_line(2);
  c = tx_test_line(3);
  d = tx_test_line(4);
  apply_reset(4);

  txn = u_core.tx_begin();
  u_core.store(dw_at(a, 0));
  u_core.load(dw_at(a, 0));
  u_core.store(dw_at(b, 1), 8'h0f);
  u_core.load(dw_at(b, 1));
  u_core.load(dw_at(c, 2));
  u_core.tx_commit();
  u_core.wait_tx(txn, record);
  tx_expect_end(record, TxCommitted, CauseNone, "stores and loads");
  u_peer0.load(dw_at(a, 0));
  u_peer0.load(dw_at(b, 1));
  wait_idle();

  txn = u_core.tx_begin();
  u_core.store(dw_at(a, 1));
  u_core.store(dw_at(d, 0));
  u_core.load(dw_at(a, 1));
  u_core.tx_abort(8'h5a);
  u_core.wait_tx(txn, record);
  tx_expect_end(record, TxAborted, CauseExplicit, "explicit abort");
  if (record.code != 8'h5a) fail($sformatf("explicit abort recorded code %02h", record.code));
  wait_idle();
  u_peer1.load(dw_at(a, 1));
  u_peer1.load(dw_at(d, 0));
  wait_idle();

  txn = u_core.tx_begin();
  for (int depth = 2; depth <= MaxDepth; depth++) u_core.control(CtrlBegin);
  u_core.store(dw_at(c, 3));
  u_core.control(CtrlCommit);
  do @(posedge clk); while (!u_core.idle());
  tx_csr_expect(CsrStatus, 32'h61, "STATUS at depth 6");
  u_core.control(CtrlBegin);
  u_core.control(CtrlBegin);
  u_core.wait_tx(txn, record);
  tx_csr_expect(CsrStatus, 32'h0, "STATUS after a nesting abort");
  tx_expect_end(record, TxAborted, CauseNesting, "BEGIN at depth 7");
  if (record.max_depth != MaxDepth) fail($sformatf("nesting reached depth %0d", record.max_depth));
  u_core.tx_commit();
  u_core.tx_abort(8'h01);
  wait_idle();

  // a read line taken by a transactional and by a plain store of a peer
  for (int kind = 0; kind < 2; kind++) begin
    txn = u_core.tx_begin();
    u_core.load(dw_at(b, 0));
    u_core.store(dw_at(c, 0));
    do @(posedge clk); while (!u_core.idle());
    if (kind == 0) u_peer0.store(dw_at(b, 3), 8'hff, 1'b1);
    else u_peer1.store(dw_at(b, 3), 8'hff, 1'b0);
    u_core.wait_tx(txn, record);
    tx_expect_end(record, TxAborted, (kind == 0) ? CauseConflict : CauseNontxConflict, "peer store to a read line");
    u_core.tx_commit();
    wait_idle();
  end

  txn = u_core.tx_begin();
  u_core.load(dw_at(a, 2));
  do @(posedge clk); while (!u_core.idle());
  u_core.irq_pulse_max = 2;
  u_core.irq_pulse_permille = 1000;
  @(posedge clk);
  u_core.irq_pulse_permille = 0;
  u_core.wait_tx(txn, record);
  tx_expect_end(record, TxAborted, CauseInterrupt, "irq_i");
  u_core.tx_commit();
  wait_idle();
  tx_check_counters("after the smoke cases");
  finish_test();
endtask

// commit time with the write set already drained, for 1 to 64 lines, clean and dirty
task automatic test_tx_commit_latency();
  int unsigned sizes[5] = '{1, 2, 8, 32, 64};
  int unsigned txn;
  int unsigned worst;
  int unsigned figure;
  tx_record_t record;
  u_home.credit_hold_permille = 0;
  u_home.miss_latency_min = 20;
  u_home.miss_latency_max = 40;
  apply_reset(4);
  worst = 0;
  for (int pass = 0; pass < 2; pass++) begin
    foreach (sizes[s]) begin
      // the write set starts as clean E lines, or as dirty M lines that need clean copies
      for (int i = 0; i < int'(sizes[s]); i++) u_home.probe_directory(tx_test_line(i), 1'b1);
      wait_idle();
      for (int i = 0; i < int'(sizes[s]); i++) begin
        if (pass == 0) u_core.load(dw_at(tx_test_line(i), 0));
        else u_core.store(dw_at(tx_test_line(i), 0));
      end
      u_core.control(CtrlFence);
      wait_idle();

      txn = u_core.tx_begin();
      for (int i = 0; i < int'(sizes[s]); i++) u_core.store(dw_at(tx_test_line(i), (s + pass) % 8));
      do @(posedge clk); while (!u_core.all_accepted());
      wait_idle();
      wait_cycles(100);
      u_core.tx_commit();
      u_core.wait_tx(txn, record);
      tx_expect_end(record, TxCommitted, CauseNone, "commit latency");
      figure = u_core.last_commit_latency - 1;
      if (figure > worst) worst = figure;
      measure($sformatf("tx_commit_cycles_%0d_%s_lines", sizes[s], (pass == 0) ? "clean" : "dirty"), real'(figure),
              2.0, 1'b0);
      u_peer0.load(dw_at(tx_test_line(0), (s + pass) % 8));
      u_peer1.load(dw_at(tx_test_line(sizes[s] - 1), (s + pass) % 8));
      wait_idle();
    end
  end
  measure("tx_commit_cycles_after_drain", real'(worst), 2.0, 1'b0);

  // with the stores still buffered the response also waits for the drain (reported only)
  txn = u_core.tx_begin();
  for (int i = 0; i < 8; i++) u_core.store(dw_at(tx_test_line(i), 6));
  u_core.tx_commit();
  u_core.wait_tx(txn, record);
  tx_expect_end(record, TxCommitted, CauseNone, "commit behind buffered stores");
  info($sformatf("commit issued behind 8 buffered stores answered %0d cycles after acceptance",
                 u_core.last_commit_latency));
  finish_test();
endtask

// source 0: home probe, 1: peer store, 2: peer load
typedef struct {
  string       name;
  bit          write;
  bit          dirty;
  bit          shared;
  int unsigned source;
  bit          inval;
  bit          req_tx;
  bit          conflict;
  bit          data;
} conflict_case_t;

// one conflicting snoop per case: abort report and SNP_RSP times, outcome, registers
task automatic test_tx_conflict_latency();
  conflict_case_t cases[$];
  int unsigned txn;
  int unsigned abort_worst;
  int unsigned rsp_worst;
  int unsigned abort_latency;
  int unsigned rsp_latency;
  int first_snoop;
  int found;
  line_t line;
  tx_record_t record;
  logic [ApbDataWidth-1:0] value;
  longint unsigned accepted;
  cases.push_back('{name: "read set E, SNP_INVAL plain", write: 0, dirty: 0, shared: 0, source: 0, inval: 1,
                    req_tx: 0, conflict: 1, data: 0});
  cases.push_back('{name: "read set S, peer store tx", write: 0, dirty: 0, shared: 1, source: 1, inval: 1,
                    req_tx: 1, conflict: 1, data: 0});
  cases.push_back('{name: "read set M, SNP_INVAL tx", write: 0, dirty: 1, shared: 0, source: 0, inval: 1,
                    req_tx: 1, conflict: 1, data: 1});
  cases.push_back('{name: "write set, peer load tx", write: 1, dirty: 0, shared: 0, source: 2, inval: 0,
                    req_tx: 1, conflict: 1, data: 0});
  cases.push_back('{name: "write set, peer store plain", write: 1, dirty: 0, shared: 0, source: 1, inval: 1,
                    req_tx: 0, conflict: 1, data: 0});
  cases.push_back('{name: "write set of a dirty line, SNP_SHARED plain", write: 1, dirty: 1, shared: 0, source: 0,
                    inval: 0, req_tx: 0, conflict: 1, data: 0});
  cases.push_back('{name: "write set of a dirty line, SNP_INVAL tx", write: 1, dirty: 1, shared: 0, source: 0,
                    inval: 1, req_tx: 1, conflict: 1, data: 0});
  cases.push_back('{name: "read set M, SNP_SHARED tx", write: 0, dirty: 1, shared: 0, source: 0, inval: 0,
                    req_tx: 1, conflict: 0, data: 1});
  u_home.credit_hold_permille = 0;
  apply_reset(4);
  abort_worst = 0;
  rsp_worst = 0;

  foreach (cases[k]) begin
    line = tx_test_line(k + 8);
    if (cases[k].shared) u_peer0.load(dw_at(line, 0));
    u_core.load(dw_at(line, 1));
    if (cases[k].dirty) begin
      u_core.store(dw_at(line, 2));
      u_core.control(CtrlFence);
    end
    wait_idle();

    txn = u_core.tx_begin();
    if (cases[k].write) u_core.store(dw_at(line, 3));
    else u_core.load(dw_at(line, 3));
    do @(posedge clk); while (!u_core.all_accepted() || u_core.outstanding_count() != 0);
    wait_idle();
    wait_cycles(40);

    first_snoop = u_home.snoop_log.size();
    case (cases[k].source)
      0: u_home.probe_directory(line, cases[k].inval, cases[k].req_tx);
      1: u_peer1.store(dw_at(line, 4), 8'hff, cases[k].req_tx);
      default: u_peer1.load(dw_at(line, 4), 8'hff, cases[k].req_tx);
    endcase
    if (!cases[k].conflict) begin
      wait_idle();
      u_core.tx_commit();
    end
    u_core.wait_tx(txn, record);
    if (cases[k].conflict) begin
      u_core.tx_commit();
      tx_expect_end(record, TxAborted, cases[k].req_tx ? CauseConflict : CauseNontxConflict, cases[k].name);
    end else begin
      tx_expect_end(record, TxCommitted, CauseNone, cases[k].name);
    end
    wait_idle();

    found = -1;
    for (int i = first_snoop; i < u_home.snoop_log.size(); i++) if (u_home.snoop_log[i].line == line) found = i;
    if (found < 0) fail($sformatf("%s: no snoop reached the core", cases[k].name));
    accepted = u_home.snoop_log[found].sent + 1;
    rsp_latency = int'(u_home.snoop_log[found].answered - accepted);
    if (u_home.snoop_log[found].data != cases[k].data) begin
      fail($sformatf("%s: SNP_RSP data flag %0d, expected %0d", cases[k].name, u_home.snoop_log[found].data,
                     cases[k].data));
    end
    if (cases[k].conflict && u_home.snoop_log[found].state != MesiI) begin
      fail($sformatf("%s: SNP_RSP state %s, expected I", cases[k].name, u_home.snoop_log[found].state.name()));
    end
    if (rsp_latency > rsp_worst) rsp_worst = rsp_latency;
    if (cases[k].conflict) begin
      abort_latency = int'(record.report_rise - accepted);
      if (abort_latency > abort_worst) abort_worst = abort_latency;
      info($sformatf("%s: abort report %0d cycles and SNP_RSP %0d cycles after the snoop", cases[k].name,
                     abort_latency, rsp_latency));
      tx_csr_expect(CsrLastAbort, ApbDataWidth'(record.cause), $sformatf("LAST_ABORT after %s", cases[k].name));
      tx_csr_expect(CsrLastAbortLine, line[31:0], $sformatf("LAST_ABORT_LINE after %s", cases[k].name));
      tx_csr_expect(CsrLastAbortLineHi, ApbDataWidth'(line[37:32]), $sformatf("LAST_ABORT_LINE_HI after %s",
                                                                           cases[k].name));
    end
  end
  tx_check_counters("after the conflict cases");
  measure("tx_conflict_abort_cycles", real'(abort_worst), 4.0, 1'b0);
  measure("tx_conflict_snp_rsp_cycles", real'(rsp_worst), 8.0, 1'b0);
  finish_test();
endtask

// SRAM macro enables per access and gate figure over the random transactional mix
task automatic test_tx_power_mix();
  longint unsigned measured;
  longint unsigned loads;
  longint unsigned stores;
  longint unsigned tx_start;
  longint unsigned aborted_start;
  longint unsigned async_start;
  logic [ApbDataWidth-1:0] reg_loads;
  logic [ApbDataWidth-1:0] reg_stores;
  logic [ApbDataWidth-1:0] reg_data;
  logic [ApbDataWidth-1:0] reg_tag;
  logic [ApbDataWidth-1:0] reg_gated;
  logic [ApbDataWidth-1:0] reg_cycles;
  line_t shared[$];
  bit error;
  measured = 100_000;
  void'($value$plusargs("mix_cycles=%d", measured));
  mix = PlanMix;
  u_home.miss_latency_min = 20;
  u_home.miss_latency_max = 60;
  u_home.fill_error_permille = 0;
  u_home.credit_hold_permille = 200;
  apply_reset(4);
  for (int i = 0; i < MixSharedLines; i++) shared.push_back(mix_line(MixSharedBase, i));

  // the hot region is touched once
  for (int i = 0; i < MixHotLines; i++) u_core.load(dw_at(mix_line(MixHotBase, i), 0), 8'hff, 0, 0, 0, 1'b1);
  wait_idle();

  u_peer0.pool = shared;
  u_peer1.pool = shared;
  u_peer0.op_permille = 31;
  u_peer1.op_permille = 31;
  u_peer0.run_max = 4;
  u_peer1.run_max = 4;
  u_peer0.tx_permille = 500;
  u_peer1.tx_permille = 500;
  u_apb.write(CsrControl, 32'h1, error);
  if (error) fail("write of CONTROL raised PSLVERR");
  loads = u_core.loads_accepted;
  stores = u_core.stores_accepted;
  tx_start = u_core.tx_cycles;
  aborted_start = u_core.aborted_cycles;
  async_start = u_core.async_aborts;
  mix_traffic(measured);
  u_peer0.op_permille = 0;
  u_peer1.op_permille = 0;
  wait_idle();

  tx_csr_read(CsrLoads, reg_loads);
  tx_csr_read(CsrStores, reg_stores);
  tx_csr_read(CsrDataEnables, reg_data);
  tx_csr_read(CsrTagEnables, reg_tag);
  tx_csr_read(CsrGatedCycles, reg_gated);
  tx_csr_read(CsrCycles, reg_cycles);
  if (64'(reg_loads) != u_core.loads_accepted - loads || 64'(reg_stores) != u_core.stores_accepted - stores) begin
    fail($sformatf("LOADS %0d and STORES %0d, the core accepted %0d and %0d", reg_loads, reg_stores,
                   u_core.loads_accepted - loads, u_core.stores_accepted - stores));
  end
  info($sformatf("mix: %0d runs, %0d in transactions, %0d loads %0d stores, %0d reads to the home node",
                 mix_runs, mix_tx_runs, reg_loads, reg_stores, u_home.dut_reads));
  measure("sram_enables_per_access", (real'(reg_data) + real'(reg_tag)) / real'(reg_loads + reg_stores), 1.3, 1'b0);
  $display("MEASURE data_enables_per_access %0.4f reported", real'(reg_data) / real'(reg_loads + reg_stores));
  $display("MEASURE tag_enables_per_access %0.4f reported", real'(reg_tag) / real'(reg_loads + reg_stores));
  gate_figure("mix", 64'(reg_gated), 64'(reg_cycles), u_core.tx_cycles - tx_start, u_core.aborted_cycles - aborted_start,
              u_core.async_aborts - async_start, 1'b1);
  finish_test();
endtask

// random transactional traffic with conflicts, interrupts, explicit and nesting aborts,
// backpressure everywhere and, in the variant, resets in the middle of transactions
task automatic test_random_tx(bit with_resets);
  longint unsigned length;
  longint unsigned chunk;
  longint unsigned done;
  int unsigned resets;
  line_t shared[$];
  line_t probes[$];
  int unsigned last;
  length = 100_000;
  void'($value$plusargs("tx_cycles=%d", length));
  mix = '{load_permille: 600, shared_permille: 100, cold_permille: 30, tx_share_permille: 600, tx_runs_min: 1,
          tx_runs_max: 8, nest_permille: 200, abort_permille: 100, deep_permille: 30, fence_permille: 20,
          set_permille: 50};
  u_home.miss_latency_min = 2;
  u_home.miss_latency_max = 60;
  u_home.fill_error_permille = 3;
  u_home.credit_hold_permille = 300;
  u_home.probe_permille = 4;
  u_home.probe_tx_permille = 500;
  u_home.abort_probe_permille = 300;
  u_core.irq_pulse_permille = 1;
  u_core.irq_pulse_max = 6;
  u_core.abort_delay_min = 0;
  u_core.abort_delay_max = 6;
  u_core.abort_ready_permille = 700;
  u_core.abort_ready_early_permille = 50;
  aim_permille = 15;
  void'($value$plusargs("credit_hold=%d", u_home.credit_hold_permille));
  void'($value$plusargs("fill_error=%d", u_home.fill_error_permille));
  apply_reset(4);
  for (int i = 0; i < MixSharedLines; i++) shared.push_back(mix_line(MixSharedBase, i));
  for (int i = 0; i < 32; i++) probes.push_back(mix_line(MixHotBase, i));
  probes = {probes, shared};
  u_home.probe_pool = probes;
  u_peer0.pool = shared;
  u_peer1.pool = shared;
  u_peer0.op_permille = 31;
  u_peer1.op_permille = 31;
  u_peer0.run_max = 4;
  u_peer1.run_max = 4;
  u_peer0.tx_permille = 500;
  u_peer1.tx_permille = 500;

  resets = with_resets ? 4 : 0;
  done = 0;
  for (int unsigned r = 0; r <= resets; r++) begin
    chunk = (r == resets) ? length - done : longint'(urange(2_000, int'(length / 64'(resets + 1))));
    mix_traffic(chunk);
    done += chunk;
    if (r == resets) break;

    // reset while a transaction runs, a few cycles into it
    for (int wait_count = 0; wait_count < 2000 && tb_model_pkg::tx_state != CoreActive; wait_count++) begin
      if (u_core.load_queue.size() + u_core.store_queue.size() < 12) mix_next();
      @(posedge clk);
    end
    wait_cycles(urange(0, 12));
    info($sformatf("reset with transaction %0d %s", tb_model_pkg::tx_id, tb_model_pkg::tx_state.name()));
    apply_reset(urange(1, 4));
  end
  mix_close();
  aim_permille = 0;
  u_peer0.op_permille = 0;
  u_peer1.op_permille = 0;
  u_home.probe_permille = 0;
  u_core.irq_pulse_permille = 0;
  wait_idle();
  info($sformatf("mix: %0d runs, %0d in transactions; peers ran %0d transactional runs; %0d aimed snoops",
                 mix_runs, mix_tx_runs, u_peer0.tx_runs + u_peer1.tx_runs, aimed));
  if (!with_resets) begin
    tx_check_counters("at the end");
    tx_csr_expect(CsrStatus, 32'h0, "STATUS at the end");
    last = 0;
    foreach (tb_model_pkg::tx_log[id]) if (tb_model_pkg::tx_log[id].outcome == TxAborted) last = id;
    if (last != 0) begin
      tx_csr_expect(CsrLastAbort, {16'h0, tb_model_pkg::tx_log[last].code, 5'h0, tb_model_pkg::tx_log[last].cause},
                    "LAST_ABORT at the end");
    end
  end
  if (tb_model_pkg::conflicts_checked != 0) begin
    measure("tx_conflict_abort_cycles_random", real'(tb_model_pkg::conflict_abort_max), 4.0, 1'b0);
    measure("tx_conflict_snp_rsp_cycles_random", real'(tb_model_pkg::conflict_rsp_max), 8.0, 1'b0);
  end else begin
    fail("no conflicting snoop was checked");
  end
  finish_test();
endtask

`ADL_TEST(tx_model_smoke, test_tx_model_smoke())
`ADL_TEST(tx_commit_latency, test_tx_commit_latency())
`ADL_TEST(tx_conflict_latency, test_tx_conflict_latency())
`ADL_TEST(tx_power_mix, test_tx_power_mix())
`ADL_TEST(random_tx, test_random_tx(1'b0))
`ADL_TEST(random_tx_reset, test_random_tx(1'b1))
