package tb_model_pkg;
  import adl_pkg::*;
  import tb_pkg::*;

  localparam int unsigned NumLoadIds = 2 ** LoadIdWidth;

  // A store of the core is pending from acceptance until its data is seen leaving the
  // cache (snoop data, write-back) or a FENCE answers. Only then is it placed in the
  // coherence order of its bytes.
  typedef struct {
    longint unsigned seq;
    logic [7:0]      value;
    bit              uncertain;
  } pending_store_t;

  typedef struct {
    logic [7:0]  value;
    int unsigned version;
    bit          pending;
    bit          own;
  } candidate_t;

  // A load of a running transaction returns its own newest older store where there is one, and
  // memory just before the commit for its other bytes. Both are checked when the transaction
  // commits, because a load answered after an abort that the port does not show yet may
  // return memory instead. A load still unanswered at the commit keeps its values in expected.
  typedef struct {
    bit              valid;
    longint unsigned seq;
    dw_t             dw;
    logic [7:0]      be;
    bit              may_error;
    longint unsigned accepted;
    int unsigned     txn;
    logic [7:0]      own_mask;
    logic [63:0]     own_data;
    bit              commit_check;
    logic [63:0]     expected;
  } load_t;

  typedef struct {
    longint unsigned seq;
    logic [7:0]      value;
  } tx_store_t;

  typedef struct {
    int          id;
    dw_t         dw;
    logic [7:0]  be;
    logic [7:0]  own_mask;
    logic [63:0] own_data;
    logic [63:0] data;
  } tx_load_t;

  typedef struct {
    int unsigned     index;
    line_t           line;
    adl_snp_op_e     op;
    bit              req_tx;
    longint unsigned accepted;
    int unsigned     txn;
    bit              judged;
    string           footprint;
  } snoop_note_t;

  // golden memory in coherence order
  logic [7:0]      golden_value[addr_t];
  int unsigned     golden_version[addr_t];
  longint unsigned golden_source[addr_t];
  pending_store_t  pending[addr_t][$];
  int unsigned     fresh_count[addr_t];

  // outstanding loads of the core and the values each may still return
  load_t      loads[NumLoadIds];
  candidate_t candidates[NumLoadIds][DwBytes][$];

  int              error_window[line_t];
  bit              store_lines[line_t];
  longint unsigned next_seq = 1;

  // transaction of the core
  bit              sig_build = 1'b0;
  core_tx_state_e  tx_state = CoreIdle;
  int unsigned     tx_id = 0;
  int unsigned     tx_depth = 0;
  adl_cause_e      tx_cause = CauseNone;
  longint unsigned tx_abort_seen = 0;
  longint unsigned tx_report_due = 0;
  bit              tx_commit_waiting = 1'b0;
  longint unsigned tx_commit_accepted = 0;
  bit              tx_applied = 1'b0;
  longint unsigned tx_active_since = 0;
  longint unsigned tx_fills_at_begin = 0;
  bit              tx_irq_any = 1'b0;
  string           tx_must_abort = "";
  tx_store_t       tx_stores[addr_t][$];
  bit              tx_store_lines[line_t];
  longint unsigned tx_read_lines[line_t];
  longint unsigned tx_written_lines[line_t];
  bit              tx_error_lines[line_t];
  bit              tx_touched[line_t];
  tx_load_t        tx_loads[$];
  tx_record_t      tx_log[int unsigned];
  int unsigned     tx_last = 0;

  // lines the home node checks after an abort, snoops that must abort, recent snoops
  line_t           abort_lines[$];
  snoop_note_t     snoop_watch[$];
  snoop_note_t     recent_snoops[$];
  bit              conflict_snoop[int unsigned];
  int unsigned     snoop_serial = 0;
  longint unsigned fills_seen = 0;

  // holders of each line at the fabric boundary, for the single-writer check
  int unsigned     holds[line_t][NumAgents];

  // transaction figures
  longint unsigned tx_begun = 0;
  longint unsigned tx_commits = 0;
  longint unsigned tx_aborts[NumCauses];
  longint unsigned tx_commits_seen_early = 0;
  longint unsigned tx_loads_checked = 0;
  longint unsigned conflicts_checked = 0;
  int unsigned     conflict_abort_max = 0;
  int unsigned     conflict_rsp_max = 0;
  longint unsigned conflict_rsp_count = 0;
  longint unsigned snoops_in_commit = 0;

  // counters
  longint unsigned loads_checked = 0;
  longint unsigned load_errors = 0;
  longint unsigned lines_observed = 0;
  longint unsigned stores_placed = 0;

  function automatic longint unsigned take_seq();
    next_seq++;
    return next_seq - 1;
  endfunction

  function automatic logic [7:0] initial_byte(addr_t address);
    logic [63:0] hash;
    hash = 64'(address) * 64'h9e37_79b9_7f4a_7c15;
    return hash[47:40] ^ hash[23:16];
  endfunction

  // Loops over load ids, bytes and lanes stay rolled throughout the testbench, because
  // the simulator inlines these functions at every call and unrolled copies make the build slow.
  function automatic line_data_t initial_line(line_t line);
    line_data_t data;
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) data[8*b+:8] = initial_byte(line_address(line) + addr_t'(b));
    return data;
  endfunction

  function automatic logic [7:0] golden(addr_t address);
    if (golden_value.exists(address)) return golden_value[address];
    return initial_byte(address);
  endfunction

  function automatic int unsigned version(addr_t address);
    if (golden_version.exists(address)) return golden_version[address];
    return 0;
  endfunction

  function automatic longint unsigned source(addr_t address);
    if (golden_source.exists(address)) return golden_source[address];
    return 0;
  endfunction

  function automatic void set_golden(addr_t address, logic [7:0] value, longint unsigned store_seq);
    golden_value[address] = value;
    golden_version[address] = version(address) + 1;
    golden_source[address] = store_seq;
  endfunction

  // candidate tracking
  function automatic bit covers(int id, addr_t address);
    return loads[id].valid && dw_of(address) == loads[id].dw && loads[id].be[address[2:0]];
  endfunction

  function automatic void add_candidate(int id, int lane, logic [7:0] value, int unsigned ver, bit is_pending,
                                        bit is_own = 1'b0);
    foreach (candidates[id][lane][c]) begin
      if (candidates[id][lane][c].value == value && candidates[id][lane][c].pending == is_pending &&
          candidates[id][lane][c].own == is_own) return;
    end
    candidates[id][lane].push_back('{value: value, version: ver, pending: is_pending, own: is_own});
  endfunction

  function automatic bit tx_live(int unsigned txn);
    return txn != 0 && txn == tx_id && tx_state == CoreActive;
  endfunction

  // The view of a load is its newest older store still pending, else the golden value.
  // A golden value written by a younger store of the core is never a legal result.
  function automatic void add_view(int id, int lane);
    addr_t address;
    int last;
    address = dw_address(loads[id].dw) + addr_t'(lane);
    last = -1;
    if (pending.exists(address)) begin
      foreach (pending[address][i]) begin
        if (pending[address][i].seq < loads[id].seq) last = i;
      end
    end
    if (last >= 0) begin
      add_candidate(id, lane, pending[address][last].value, 0, 1'b1);
      if (!pending[address][last].uncertain) return;
    end
    if (source(address) == 0 || source(address) < loads[id].seq) begin
      add_candidate(id, lane, golden(address), version(address), 1'b0);
    end
  endfunction

  function automatic void refresh(addr_t address);
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      if (covers(id, address)) add_view(id, int'(address[2:0]));
    end
  endfunction

  function automatic bit is_live(addr_t address, logic [7:0] value);
    if (value == golden(address)) return 1'b1;
    if (tx_stores.exists(address)) begin
      foreach (tx_stores[address][i]) if (tx_stores[address][i].value == value) return 1'b1;
    end
    if (pending.exists(address)) begin
      foreach (pending[address][i]) if (pending[address][i].value == value) return 1'b1;
    end
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      if (covers(id, address)) begin
        foreach (candidates[id][address[2:0]][c]) begin
          if (candidates[id][address[2:0]][c].value == value) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Every write picks a byte value that no reader can still legally return, so a value
  // read back names exactly one write.
  function automatic logic [7:0] fresh_byte(addr_t address);
    int unsigned count;
    logic [7:0] value;
    count = fresh_count.exists(address) ? fresh_count[address] : 0;
    value = initial_byte(address);
    /*verilator unroll_disable*/
    for (int tries = 0; tries < 512; tries++) begin
      count++;
      value = initial_byte(address) + 8'(count);
      if (!is_live(address, value)) break;
    end
    fresh_count[address] = count;
    return value;
  endfunction

  function automatic logic [DwBits-1:0] fresh_dw(dw_t dw, logic [7:0] be);
    logic [DwBits-1:0] data;
    data = rng64();
    /*verilator unroll_disable*/
    for (int lane = 0; lane < DwBytes; lane++) begin
      if (be[lane]) data[8*lane+:8] = fresh_byte(dw_address(dw) + addr_t'(lane));
    end
    return data;
  endfunction

  // core side
  function automatic void dut_store(longint unsigned seq, dw_t dw, logic [7:0] be, logic [DwBits-1:0] data);
    addr_t address;

    // stores of a transaction wait for its commit, stores in ABORTED are dropped
    if (tx_state == CoreAborted) return;
    if (tx_state == CoreActive) begin
      /*verilator unroll_disable*/
      for (int lane = 0; lane < DwBytes; lane++) begin
        if (be[lane]) tx_stores[dw_address(dw) + addr_t'(lane)].push_back('{seq: seq, value: data[8*lane+:8]});
      end
      tx_store_lines[line_of_dw(dw)] = 1'b1;
      tx_touched[line_of_dw(dw)] = 1'b1;
      tx_log[tx_id].stores++;
      return;
    end
    /*verilator unroll_disable*/
    for (int lane = 0; lane < DwBytes; lane++) begin
      if (be[lane]) begin
        address = dw_address(dw) + addr_t'(lane);
        pending[address].push_back('{seq: seq, value: data[8*lane+:8], uncertain: 1'b0});
      end
    end
    store_lines[line_of_dw(dw)] = 1'b1;
  endfunction

  function automatic void dut_load_accept(int id, longint unsigned seq, dw_t dw, logic [7:0] be);
    line_t line;
    if (loads[id].valid) fail($sformatf("load id %0d accepted while still outstanding", id));
    line = line_of_dw(dw);
    loads[id] = '{valid: 1'b1, seq: seq, dw: dw, be: be, may_error: 1'b0, accepted: cycle, txn: 0, own_mask: '0,
                  own_data: '0, commit_check: 1'b0, expected: '0};
    if (error_window.exists(line) && error_window[line] > 0) loads[id].may_error = 1'b1;
    if (tx_state == CoreActive) begin
      loads[id].txn = tx_id;
      tx_touched[line] = 1'b1;
      tx_log[tx_id].loads++;
    end
    /*verilator unroll_disable*/
    for (int lane = 0; lane < DwBytes; lane++) begin
      candidates[id][lane].delete();
      if (!be[lane]) continue;
      if (loads[id].txn != 0) own_view(id, lane);
      add_view(id, lane);
    end
  endfunction

  // the newest store of the running transaction accepted before the load
  function automatic void own_view(int id, int lane);
    addr_t address;
    address = dw_address(loads[id].dw) + addr_t'(lane);
    if (!tx_stores.exists(address)) return;
    for (int i = tx_stores[address].size() - 1; i >= 0; i--) begin
      if (tx_stores[address][i].seq < loads[id].seq) begin
        add_candidate(id, lane, tx_stores[address][i].value, 0, 1'b1, 1'b1);
        loads[id].own_mask[lane] = 1'b1;
        loads[id].own_data[8*lane+:8] = tx_stores[address][i].value;
        return;
      end
    end
  endfunction

  function automatic string legal_list(int id, int lane);
    string text;
    text = "";
    foreach (candidates[id][lane][c]) begin
      text = {text, $sformatf(" %02h", candidates[id][lane][c].value)};
    end
    return text;
  endfunction

  // per-location order: loads of one byte never go back in coherence order
  function automatic void order_loads(int id, addr_t address, candidate_t seen);
    int lane;
    int unsigned now_version;
    lane = int'(address[2:0]);
    now_version = version(address);
    if (seen.own) return;
    /*verilator unroll_disable*/
    for (int other = 0; other < NumLoadIds; other++) begin
      if (other == id || !covers(other, address)) continue;
      for (int c = candidates[other][lane].size() - 1; c >= 0; c--) begin
        if (candidates[other][lane][c].pending || candidates[other][lane][c].own) continue;
        if (!seen.pending) begin
          if (loads[other].seq > loads[id].seq && candidates[other][lane][c].version < seen.version)
            candidates[other][lane].delete(c);
          else if (loads[other].seq < loads[id].seq && candidates[other][lane][c].version > seen.version)
            candidates[other][lane].delete(c);
        end else if (loads[other].seq > loads[id].seq && candidates[other][lane][c].version <= now_version) begin
          candidates[other][lane].delete(c);
        end
      end
    end
  endfunction

  function automatic void dut_load_response(int id, logic [DwBits-1:0] data, logic error);
    addr_t address;
    int match;
    if (!loads[id].valid) fail($sformatf("load response for id %0d, which is not outstanding", id));
    if (error) begin
      if (!loads[id].may_error) begin
        fail($sformatf("load id %0d at 0x%h answered with error, but no fill error reached its line",
                       id, dw_address(loads[id].dw)));
      end
      load_errors++;
    end else begin
      /*verilator unroll_disable*/
      for (int lane = 0; lane < DwBytes; lane++) begin
        if (!loads[id].be[lane]) continue;
        address = dw_address(loads[id].dw) + addr_t'(lane);
        match = -1;
        foreach (candidates[id][lane][c]) begin
          if (candidates[id][lane][c].value == data[8*lane+:8]) begin
            if (match < 0 || !candidates[id][lane][c].pending) match = c;
          end
        end
        if (match < 0) begin
          fail($sformatf("load id %0d at 0x%h lane %0d returned %02h, legal:%s",
                         id, dw_address(loads[id].dw), lane, data[8*lane+:8], legal_list(id, lane)));
        end
        order_loads(id, address, candidates[id][lane][match]);
        if (loads[id].commit_check && data[8*lane+:8] != loads[id].expected[8*lane+:8] &&
            (loads[id].own_mask[lane] || !uncertain_value(address, data[8*lane+:8]))) begin
          fail($sformatf("load id %0d of committed transaction %0d at 0x%h lane %0d returned %02h, memory held %02h at the commit",
                         id, loads[id].txn, dw_address(loads[id].dw), lane, data[8*lane+:8],
                         loads[id].expected[8*lane+:8]));
        end
      end
      if (tx_live(loads[id].txn)) begin
        tx_loads.push_back('{id: id, dw: loads[id].dw, be: loads[id].be, own_mask: loads[id].own_mask,
                             own_data: loads[id].own_data, data: data});
        if ((loads[id].be & ~loads[id].own_mask) != '0 && !tx_read_lines.exists(line_of_dw(loads[id].dw))) begin
          tx_read_lines[line_of_dw(loads[id].dw)] = cycle;
        end
      end
    end
    loads[id].valid = 1'b0;
    for (int lane = 0; lane < DwBytes; lane++) candidates[id][lane].delete();
    loads_checked++;
  endfunction

  function automatic int outstanding_loads();
    int count;
    count = 0;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) if (loads[id].valid) count++;
    return count;
  endfunction

  // FENCE answered: every older store is in the cache in M, so it is ordered now
  function automatic void dut_fence(longint unsigned fence_seq);
    int last;
    if (tx_state == CoreActive) tx_fence_lines(fence_seq);
    foreach (pending[address]) begin
      last = -1;
      foreach (pending[address][i]) begin
        if (pending[address][i].seq < fence_seq && !pending[address][i].uncertain) last = i;
      end
      for (int i = 0; i <= last; i++) begin
        set_golden(address, pending[address][0].value, pending[address][0].seq);
        void'(pending[address].pop_front());
        stores_placed++;
      end
      if (last >= 0) refresh(address);
    end
  endfunction

  // Data leaving the core (snoop data, write-back). Each byte is the golden value or one of
  // the pending stores, and a matched store places it and every older one in order.
  function automatic void dut_data_out(line_t line, line_data_t data, string what);
    addr_t address;
    logic [7:0] value;
    int index;
    tx_leak_check(line, data, what);
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      address = line_address(line) + addr_t'(b);
      value = data[8*b+:8];
      index = -1;
      if (pending.exists(address)) begin
        for (int i = pending[address].size() - 1; i >= 0; i--) begin
          if (pending[address][i].value == value) begin
            index = i;
            break;
          end
        end
      end
      if (index >= 0) begin
        for (int i = 0; i <= index; i++) begin
          set_golden(address, pending[address][0].value, pending[address][0].seq);
          void'(pending[address].pop_front());
          stores_placed++;
        end
        refresh(address);
      end else if (value != golden(address)) begin
        fail($sformatf("%s of line 0x%h byte %0d carried %02h, expected %02h or a pending store",
                       what, line, b, value, golden(address)));
      end
    end
    lines_observed++;
  endfunction

  // A fill error may drop the stores waiting on it, so a store of that line accepted up to
  // its COMP_ACK may never become visible.
  function automatic void mark_uncertain(line_t line);
    addr_t address;
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      address = line_address(line) + addr_t'(b);
      if (!pending.exists(address)) continue;
      foreach (pending[address][i]) pending[address][i].uncertain = 1'b1;
      refresh(address);
    end
  endfunction

  function automatic void fill_error_sent(line_t line);
    if (tx_state != CoreIdle) tx_error_lines[line] = 1'b1;
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      if (loads[id].valid && line_of_dw(loads[id].dw) == line) loads[id].may_error = 1'b1;
    end
    error_window[line] = (error_window.exists(line) ? error_window[line] : 0) + 1;
    mark_uncertain(line);
  endfunction

  function automatic void fill_error_acked(line_t line);
    mark_uncertain(line);
    if (error_window.exists(line) && error_window[line] > 0) error_window[line]--;
  endfunction

  // peers and the home node
  function automatic void peer_write(addr_t address, logic [7:0] value);
    set_golden(address, value, 0);
    refresh(address);
  endfunction

  function automatic void peer_read(int agent, addr_t address, logic [7:0] value);
    if (value != golden(address)) begin
      fail($sformatf("peer %0d read %02h at 0x%h, expected %02h", agent, value, address, golden(address)));
    end
  endfunction

  function automatic void check_line(line_t line, line_data_t data, string what);
    addr_t address;
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      address = line_address(line) + addr_t'(b);
      if (data[8*b+:8] != golden(address)) begin
        fail($sformatf("%s: line 0x%h byte %0d is %02h, expected %02h", what, line, b, data[8*b+:8],
                       golden(address)));
      end
    end
  endfunction

  function automatic int pending_count(addr_t address);
    if (!pending.exists(address)) return 0;
    return pending[address].size();
  endfunction

  function automatic int first_difference(line_t line, line_data_t data);
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      if (data[8*b+:8] != golden(line_address(line) + addr_t'(b))) return b;
    end
    return -1;
  endfunction

  // reset: the core loses its dirty lines, so the home node copy becomes the golden one
  function automatic void adopt_line(line_t line, line_data_t data);
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) set_golden(line_address(line) + addr_t'(b), data[8*b+:8], 0);
  endfunction

  function automatic void model_reset();
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      loads[id].valid = 1'b0;
      for (int lane = 0; lane < DwBytes; lane++) candidates[id][lane].delete();
    end
    pending.delete();
    error_window.delete();
    if (tx_state != CoreIdle) tx_finish(TxLostAtReset, CauseNone, '0, 1'b0);
    tx_clear();
    snoop_watch.delete();
    recent_snoops.delete();
    conflict_snoop.delete();
    abort_lines.delete();
    holds.delete();
  endfunction

  function automatic int certain_pending(output string first);
    int count;
    count = 0;
    first = "";
    foreach (pending[address]) begin
      foreach (pending[address][i]) begin
        if (pending[address][i].uncertain) continue;
        if (count == 0) first = $sformatf("0x%h value %02h", address, pending[address][i].value);
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit uncertain_value(addr_t address, logic [7:0] value);
    if (!pending.exists(address)) return 1'b0;
    foreach (pending[address][i]) if (pending[address][i].uncertain && pending[address][i].value == value) return 1'b1;
    return 1'b0;
  endfunction

  // transactions: the core BFM drives the state from the control port and the abort report

  function automatic void tx_clear();
    tx_state = CoreIdle;
    tx_id = 0;
    tx_depth = 0;
    tx_cause = CauseNone;
    tx_abort_seen = 0;
    tx_report_due = 0;
    tx_commit_waiting = 1'b0;
    tx_applied = 1'b0;
    tx_irq_any = 1'b0;
    tx_must_abort = "";
    tx_stores.delete();
    tx_store_lines.delete();
    tx_read_lines.delete();
    tx_written_lines.delete();
    tx_error_lines.delete();
    tx_touched.delete();
    tx_loads.delete();
  endfunction

  // BEGIN answered in IDLE: it waited for the store buffer, so every older store is in its line
  function automatic void tx_start(int unsigned txn, longint unsigned begin_seq);
    dut_fence(begin_seq);
    tx_clear();
    tx_state = CoreActive;
    tx_id = txn;
    tx_depth = 1;
    tx_active_since = cycle;
    tx_fills_at_begin = fills_seen;
    foreach (error_window[l]) if (error_window[l] > 0) tx_error_lines[l] = 1'b1;
    tx_last = txn;
    tx_begun++;
    tx_log[txn] = '{id: txn, outcome: TxRunning, cause: CauseNone, code: '0, reported: 1'b0, report_rise: 0,
                    begun: cycle, ended: 0, loads: 0, stores: 0, max_depth: 1};
  endfunction

  function automatic void tx_nest(int unsigned depth);
    tx_depth = depth;
    if (depth > tx_log[tx_id].max_depth) tx_log[tx_id].max_depth = depth;
  endfunction

  function automatic void tx_finish(tx_outcome_e outcome, adl_cause_e cause, logic [7:0] code, bit reported);
    if (tx_id == 0 || !tx_log.exists(tx_id)) return;
    tx_log[tx_id].outcome = outcome;
    tx_log[tx_id].cause = cause;
    tx_log[tx_id].code = code;
    tx_log[tx_id].reported = reported;
    tx_log[tx_id].ended = cycle;
    if (outcome == TxCommitted) tx_commits++;
    if (outcome == TxAborted) tx_aborts[cause]++;
  endfunction

  // Reads are checked against memory just before the writes land, then the writes land at once.
  function automatic void tx_commit_apply(string evidence);
    addr_t address;
    logic [7:0] value;
    if (tx_applied) return;
    if (tx_must_abort != "") fail($sformatf("transaction %0d committed after %s", tx_id, tx_must_abort));
    foreach (tx_loads[i]) begin
      /*verilator unroll_disable*/
      for (int lane = 0; lane < DwBytes; lane++) begin
        if (!tx_loads[i].be[lane]) continue;
        address = dw_address(tx_loads[i].dw) + addr_t'(lane);
        value = tx_loads[i].data[8*lane+:8];
        if (tx_loads[i].own_mask[lane]) begin
          if (value != tx_loads[i].own_data[8*lane+:8]) begin
            fail($sformatf("transaction %0d committed (%s) after reading %02h at 0x%h instead of its own store %02h",
                           tx_id, evidence, value, address, tx_loads[i].own_data[8*lane+:8]));
          end
          continue;
        end
        if (value != golden(address) && !uncertain_value(address, value)) begin
          fail($sformatf("transaction %0d committed (%s) after reading %02h at 0x%h, which memory no longer held (%02h)",
                         tx_id, evidence, value, address, golden(address)));
        end
      end
      tx_loads_checked++;
    end
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      if (!loads[id].valid || loads[id].txn != tx_id) continue;
      loads[id].commit_check = 1'b1;
      for (int lane = 0; lane < DwBytes; lane++) begin
        loads[id].expected[8*lane+:8] = loads[id].own_mask[lane] ? loads[id].own_data[8*lane+:8] :
                                        golden(dw_address(loads[id].dw) + addr_t'(lane));
      end
    end
    foreach (tx_stores[a]) begin
      set_golden(a, tx_stores[a][tx_stores[a].size()-1].value, tx_stores[a][tx_stores[a].size()-1].seq);
      stores_placed++;
    end
    foreach (tx_stores[a]) refresh(a);
    foreach (tx_store_lines[l]) store_lines[l] = 1'b1;
    tx_applied = 1'b1;
  endfunction

  // At an abort the stores vanish, reads in flight may return anything they could see, and
  // the home node must hold the value from before the transaction for every line written.
  function automatic void tx_abort_apply();
    int unsigned txn;
    txn = tx_id;
    if (tx_applied) fail($sformatf("transaction %0d aborted after snoop data had shown its commit", txn));
    tx_stores.delete();
    /*verilator unroll_disable*/
    for (int id = 0; id < NumLoadIds; id++) begin
      if (!loads[id].valid || loads[id].txn != txn) continue;
      for (int lane = 0; lane < DwBytes; lane++) if (loads[id].be[lane]) add_view(id, lane);
    end
    foreach (tx_store_lines[l]) abort_lines.push_back(l);
  endfunction

  // abort seen in ACTIVE, by a report or by a StatusAborted response
  function automatic void tx_enter_aborted(adl_cause_e cause, bit by_report);
    tx_state = CoreAborted;
    tx_cause = cause;
    if (by_report) begin
      tx_abort_seen = cycle;
      tx_log[tx_id].report_rise = cycle;
    end else begin
      tx_report_due = cycle + 8;
    end
    tx_commit_waiting = 1'b0;
    tx_abort_apply();
    tx_finish(TxAborted, cause, '0, 1'b1);
  endfunction

  // explicit and nesting aborts end at once
  function automatic void tx_end_aborted(adl_cause_e cause, logic [7:0] code);
    tx_state = CoreAborted;
    tx_abort_apply();
    tx_finish(TxAborted, cause, code, 1'b0);
    tx_clear();
  endfunction

  function automatic void tx_end_committed();
    if (!tx_applied) tx_commit_apply("commit response");
    tx_finish(TxCommitted, CauseNone, '0, 1'b0);
    tx_clear();
  endfunction

  // A FENCE answered in ACTIVE has seen every older transactional store written into its line,
  // so those lines are in the write set from its response on. A line with a fill error in the
  // transaction is left out, because the error may have dropped its store.
  function automatic void tx_fence_lines(longint unsigned fence_seq);
    line_t line;
    foreach (tx_stores[address]) begin
      line = line_of(address);
      if (tx_written_lines.exists(line) || tx_error_lines.exists(line)) continue;
      foreach (tx_stores[address][i]) begin
        if (tx_stores[address][i].seq < fence_seq) begin
          tx_written_lines[line] = cycle;
          break;
        end
      end
    end
  endfunction

  // Data of the running transaction may leave only once its outermost commit has started.
  function automatic void tx_leak_check(line_t line, line_data_t data, string what);
    addr_t address;
    logic [7:0] value;
    if (tx_state != CoreActive || tx_applied) return;
    /*verilator unroll_disable*/
    for (int b = 0; b < LineBytes; b++) begin
      address = line_address(line) + addr_t'(b);
      value = data[8*b+:8];
      if (!tx_stores.exists(address) || value == golden(address)) continue;
      foreach (tx_stores[address][i]) begin
        if (tx_stores[address][i].value != value) continue;
        if (!tx_commit_waiting) begin
          fail($sformatf("%s of line 0x%h byte %0d carried %02h, an uncommitted store of transaction %0d",
                         what, line, b, value, tx_id));
        end
        tx_commit_apply($sformatf("%s of line 0x%h", what, line));
        tx_commits_seen_early++;
        return;
      end
    end
  endfunction

  // snoops to the core, watched while a transaction runs
  function automatic int unsigned snoop_sent(line_t line, adl_snp_op_e op, bit req_tx, longint unsigned accepted);
    snoop_note_t note;
    snoop_serial++;
    note = '{index: snoop_serial, line: line, op: op, req_tx: req_tx, accepted: accepted,
             txn: (tx_state == CoreActive) ? tx_id : 0, judged: 1'b0, footprint: ""};
    recent_snoops.push_back(note);
    if (note.txn != 0 && tx_commit_waiting) snoops_in_commit++;
    if (recent_snoops.size() > 32) void'(recent_snoops.pop_front());
    if (note.txn != 0) snoop_watch.push_back(note);
    return snoop_serial;
  endfunction

  // SNP_RSP latency of conflicting snoops
  function automatic void snoop_answered(int unsigned index, int unsigned latency);
    if (!conflict_snoop.exists(index)) return;
    conflict_snoop.delete(index);
    conflict_rsp_count++;
    if (latency > conflict_rsp_max) conflict_rsp_max = latency;
  endfunction

  function automatic string snoop_text(snoop_note_t note);
    string op;
    op = (note.op == SnpInval) ? "SNP_INVAL" : "SNP_SHARED";
    return $sformatf("%s with req_tx %0d of line 0x%h, accepted in cycle %0d", op, note.req_tx, note.line,
                     note.accepted);
  endfunction

  // Why the line of a snoop is in the footprint when the snoop is accepted, as far as the port
  // shows it, or an empty string. A load answered in the acceptance cycle took its value before
  // the snoop could change the line, so it counts as a read.
  function automatic string snoop_footprint(snoop_note_t note);
    if (note.op == SnpInval && tx_read_lines.exists(note.line) && tx_read_lines[note.line] <= note.accepted) begin
      return $sformatf("read by a load answered in cycle %0d", tx_read_lines[note.line]);
    end
    if (tx_written_lines.exists(note.line) && tx_written_lines[note.line] <= note.accepted) begin
      return $sformatf("written by a store placed before a FENCE answered in cycle %0d", tx_written_lines[note.line]);
    end
    return "";
  endfunction

  // Called every cycle after the core port was sampled. A conflicting snoop accepted 4 or more
  // cycles before the StatusOk of the outermost commit is ordered before the commit, so the
  // transaction must abort, with its report at most 4 cycles after the acceptance. A snoop
  // accepted later meets the commit cycles and is not a conflict. The verdict stays in the note
  // until the transaction has ended, because the SNP_RSP can come before either end.
  function automatic void check_conflicts();
    int unsigned txn;
    snoop_note_t note;
    for (int i = snoop_watch.size() - 1; i >= 0; i--) begin
      note = snoop_watch[i];
      if (cycle < note.accepted) continue;
      txn = note.txn;

      // footprint at acceptance, judged once while the transaction still runs
      if (!note.judged) begin
        if (txn != tx_id || tx_state != CoreActive || tx_log[txn].outcome != TxRunning) begin
          snoop_watch.delete(i);
          continue;
        end
        note.footprint = snoop_footprint(note);
        if (note.footprint == "") begin
          snoop_watch.delete(i);
          continue;
        end
        note.judged = 1'b1;
        snoop_watch[i] = note;
        conflict_snoop[note.index] = 1'b1;
      end

      // end of the transaction
      case (tx_log[txn].outcome)
        TxCommitted: begin
          if (tx_log[txn].ended >= note.accepted + 4) begin
            fail($sformatf({"transaction %0d committed in cycle %0d (COMMIT accepted in cycle %0d) after %s, which",
                            " conflicted because the line was %s"}, txn, tx_log[txn].ended, tx_commit_accepted,
                           snoop_text(note), note.footprint));
          end
          conflict_snoop.delete(note.index);
          snoop_watch.delete(i);
          continue;
        end
        TxLostAtReset: begin
          snoop_watch.delete(i);
          continue;
        end
        TxAborted: begin
          if (!tx_log[txn].reported) begin
            snoop_watch.delete(i);
            continue;
          end
        end
        default: ;
      endcase

      // abort report within 4 cycles
      if (tx_log[txn].report_rise != 0) begin
        if (tx_log[txn].report_rise > note.accepted &&
            int'(tx_log[txn].report_rise - note.accepted) > int'(conflict_abort_max)) begin
          conflict_abort_max = int'(tx_log[txn].report_rise - note.accepted);
        end
        conflicts_checked++;
        snoop_watch.delete(i);
      end else if (cycle >= note.accepted + 4) begin
        fail($sformatf("%s raised no abort report within 4 cycles, although transaction %0d had the line %s",
                       snoop_text(note), txn, note.footprint));
      end
    end
  endfunction

  // a cause must have a source: a snoop of the footprint, a fill, or irq_i
  function automatic void check_cause(adl_cause_e cause, longint unsigned rise);
    bit found;
    case (cause)
      CauseConflict, CauseNontxConflict: begin
        found = 1'b0;
        foreach (recent_snoops[i]) begin
          if (recent_snoops[i].accepted + 4 < rise || recent_snoops[i].accepted >= rise) continue;
          if (recent_snoops[i].req_tx != (cause == CauseConflict)) continue;
          if (tx_store_lines.exists(recent_snoops[i].line) ||
              (recent_snoops[i].op == SnpInval && (tx_touched.exists(recent_snoops[i].line) || sig_build))) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          fail($sformatf({"transaction %0d reported %s in cycle %0d, but no snoop with that req_tx in the 4 cycles before",
                          " was a SNP_INVAL of a line it accessed or a snoop of a line it stored to"},
                         tx_id, cause.name(), rise));
        end
      end
      CauseCapacity: begin
        if (fills_seen == tx_fills_at_begin) fail($sformatf("transaction %0d reported a capacity abort with no fill since it began", tx_id));
      end
      CauseInterrupt: begin
        if (!tx_irq_any) fail($sformatf("transaction %0d reported an interrupt abort, but irq_i was never high in it", tx_id));
      end
      default: fail($sformatf("abort report with cause %s", cause.name()));
    endcase
  endfunction

  // single writer at the boundary: one agent in E or M and nobody else, or any number in S
  function automatic void set_holder(line_t line, int unsigned agent, int unsigned state, string why);
    int owners;
    int sharers;
    if (!holds.exists(line)) for (int a = 0; a < NumAgents; a++) holds[line][a] = HoldNone;
    holds[line][agent] = state;
    owners = 0;
    sharers = 0;
    for (int a = 0; a < NumAgents; a++) begin
      if (holds[line][a] == HoldOwned) owners++;
      if (holds[line][a] == HoldShared) sharers++;
    end
    if (owners > 1 || (owners == 1 && sharers > 0)) begin
      fail($sformatf("line 0x%h has %0d writers and %0d readers after %s (agent %0d)", line, owners, sharers, why,
                     agent));
    end
  endfunction

endpackage
