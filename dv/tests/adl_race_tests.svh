// reads of the core held at the home node until released
task automatic hold_reads();
  u_home.miss_latency_min = 1_000_000;
  u_home.miss_latency_max = 1_000_000;
endtask

task automatic free_reads();
  u_home.miss_latency_min = 20;
  u_home.miss_latency_max = 60;
endtask

function automatic int held_read_slot(line_t line);
  /*verilator unroll_disable*/
  for (int s = 0; s < $size(u_home.slots); s++) begin
    if (u_home.slots[s].valid && u_home.slots[s].agent == AgentDut && u_home.slots[s].line == line) return s;
  end
  return -1;
endfunction

// A released read is filled two cycles later, because the home node queues the fill at the next
// edge and the block takes it at the edge after. The tests check their offsets at the port.
task automatic release_read(line_t line, string what);
  int slot;
  slot = held_read_slot(line);
  if (slot < 0) fail($sformatf("%s: setup: the home node holds no read of line 0x%h", what, line));
  if (u_home.slots[slot].phase.name() != "PhaseGrant") begin
    fail($sformatf("%s: setup: the read of line 0x%h is in phase %s, not waiting for its grant", what, line,
                   u_home.slots[slot].phase.name()));
  end
  u_home.slots[slot].ready_at = cycle;
endtask

// An S line is upgraded by a store of a transaction that aborts, so its RD_UNIQUE stays open into
// the next transaction. That transaction loads the line offset cycles after the E fill of the
// upgrade arrives, a peer's transactional store invalidates the line, and the COMMIT, accepted
// in the cycle after the SNP_INVAL, must be answered with the conflict.
task automatic upgrade_touch_case(line_t x, int unsigned offset, string what);
  longint unsigned start;
  longint unsigned second;
  longint unsigned peer_start;
  int control;
  int commit;
  int first_load;
  int load;
  int fill;
  int snoop;
  int abort;
  int waited;
  int unsigned reads;

  share_line(x, what);
  hold_reads();

  // the first transaction leaves its upgrade open
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.store(dw_at(x, 3), 8'hff);
  wait_req(x, ReqRdUnique, start, what);
  u_core.control(CtrlAbort, 8'h5a);
  wait_ctrl_done(control + 2, what);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h5a, what);

  // the second transaction begins with the upgrade still open
  second = cycle;
  u_core.control(CtrlBegin);
  wait_ctrl_done(control + 3, what);
  expect_ctrl(control + 2, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  if (fill_of(x, start) >= 0) fail($sformatf("%s: setup: the upgrade was filled before the second transaction began", what));
  reads = u_home.reads_of(x);

  // fill and load, offset cycles apart
  first_load = u_core.load_log.size();
  free_reads();
  release_read(x, what);
  u_core.load(dw_at(x, 5), 8'hff, offset);
  waited = 0;
  while (u_core.load_log.size() == first_load || comp_ack_of(x, second) < 0) begin
    next_cycle();
    if (++waited > 400) fail($sformatf("%s: the load or the COMP_ACK of the upgrade did not come in 400 cycles", what));
  end
  fill = fill_of(x, second);
  load = latest_load(dw_at(x, 5));
  if (fill < 0) fail($sformatf("%s: COMP_ACK of line 0x%h without a fill", what, x));
  if (seen_fills[fill].error || seen_fills[fill].state != MesiE) begin
    fail($sformatf("%s: setup: the upgrade fill came %s with error %0d", what, seen_fills[fill].state.name(),
                   seen_fills[fill].error));
  end
  if (load < first_load || u_core.load_log[load].error) fail($sformatf("%s: the load of the line was not answered with data", what));
  if (u_core.load_log[load].accepted != seen_fills[fill].at + 64'(offset)) begin
    fail($sformatf("%s: setup: the load was accepted in cycle %0d, %0d cycles after the fill in cycle %0d", what,
                   u_core.load_log[load].accepted, longint'(u_core.load_log[load].accepted) - longint'(seen_fills[fill].at),
                   seen_fills[fill].at));
  end
  if (u_home.reads_of(x) != reads) fail($sformatf("%s: setup: the load sent a read of its own, so it did not meet the upgrade", what));
  if (count_reqs(x, ReqRdUnique, start) != 1) fail($sformatf("%s: setup: %0d RD_UNIQUE of the line", what, count_reqs(x, ReqRdUnique, start)));
  if (aborts_since(second) != 0) fail($sformatf("%s: an abort report before the snoop", what));

  info($sformatf("%s: upgrade fill in cycle %0d, load accepted in cycle %0d and answered in cycle %0d", what,
                 seen_fills[fill].at, u_core.load_log[load].accepted, u_core.load_log[load].answered));

  // peer write, then the COMMIT one cycle behind its snoop
  peer_start = cycle;
  u_home.hold_snoops = 1'b1;
  u_peer1.store(dw_at(x, 5), 8'hff, 1'b1);
  wait_snoop_queued(x, what);
  fire_snoops();
  next_cycle();
  commit = seen_ctrl.size();
  u_core.control(CtrlCommit);
  wait_ctrl_done(commit + 1, what);
  snoop = snoop_since(x, peer_start);
  if (snoop < 0 || seen_snoops[snoop].op != SnpInval || !seen_snoops[snoop].req_tx) begin
    fail($sformatf("%s: setup: the peer's store sent no SNP_INVAL with req_tx", what));
  end
  if (seen_ctrl[commit].accepted != seen_snoops[snoop].at + 1) begin
    fail($sformatf("%s: setup: the COMMIT was accepted in cycle %0d, the SNP_INVAL in cycle %0d", what,
                   seen_ctrl[commit].accepted, seen_snoops[snoop].at));
  end
  info($sformatf("%s: SNP_INVAL in cycle %0d, COMMIT accepted in cycle %0d and answered %s in cycle %0d", what,
                 seen_snoops[snoop].at, seen_ctrl[commit].accepted, seen_ctrl[commit].rsp.status.name(),
                 seen_ctrl[commit].answered));
  hold_abort_report(1'b0);
  settle_all();
  expect_ctrl(commit, CtrlCommit, StatusAborted, 0, CauseConflict, 8'h00, what);
  expect_one_abort(second, CauseConflict, what);
  abort = first_abort_since(second);
  check_abort_bound(snoop, abort, what);
  if (!seen_snoops[snoop].answered || seen_snoops[snoop].state != MesiI || seen_snoops[snoop].data) begin
    fail($sformatf("%s: SNP_INVAL of the read line answered %s with data %0d, expected I without data", what,
                   seen_snoops[snoop].state.name(), seen_snoops[snoop].data));
  end
endtask

task automatic test_tx_upgrade_fill_touch();
  tx_start();
  /*verilator unroll_disable*/
  for (int unsigned offset = 0; offset <= 8; offset++) begin
    upgrade_touch_case(set_line(32 + offset, 6), offset, $sformatf("load %0d cycles after the upgrade fill", offset));
  end
  finish_test();
endtask

// adl-sig: a transaction has written seven lines of a set and read the eighth, held S, so a
// transactional miss into the set evicts the read line into the signature. Three snoops of
// absent lines of other sets start offset cycles after the fill of the miss arrives (before it
// for a negative offset) and take the tag copy of the fill. A peer's transactional store to the
// evicted line must then abort the transaction. Every run starts from reset so that the way
// choices repeat.
task automatic sig_victim_case(int offset, string what);
  line_t written[$];
  line_t others[$];
  line_t x;
  line_t z;
  line_data_t values[$];
  longint unsigned start;
  longint unsigned peer_start;
  int control;
  int fill;
  int first_snoop;
  int snoop;
  int waited;
  int unsigned reads[$];
  logic [ApbDataWidth-1:0] last_line;

  x = set_line(19, 0);
  z = set_line(19, 8);
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) written.push_back(set_line(19, tag));
  others = '{set_line(20, 40), set_line(21, 40), set_line(22, 40)};
  tx_start();
  make_exclusive(written, values);
  share_line(x, what);

  // read x, write the other seven
  start = cycle;
  control = seen_ctrl.size();
  hold_abort_report(1'b1);
  u_core.control(CtrlBegin);
  u_core.load(dw_at(x, 2));
  /*verilator unroll_disable*/
  foreach (written[i]) u_core.store(dw_at(written[i], i % 8), 8'hff);
  u_core.control(CtrlFence);
  wait_ctrl_done(control + 2, what);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  expect_ctrl(control + 1, CtrlFence, StatusOk, -1, CauseNone, 8'h00, what);
  /*verilator unroll_disable*/
  foreach (written[i]) if (count_reqs(written[i], ReqRdUnique, start) != 0 || count_reqs(written[i], ReqWrClean, start) != 0) begin
    fail($sformatf("%s: setup: the store to line 0x%h did not hit its E copy", what, written[i]));
  end
  if (count_reqs(x, ReqRdShared, start) != 0) fail($sformatf("%s: setup: the load of the S line missed", what));

  // the miss into the set, its fill held
  hold_reads();
  u_core.load(dw_at(z, 0));
  wait_req(z, ReqRdShared, start, what);
  u_home.hold_snoops = 1'b1;
  /*verilator unroll_disable*/
  foreach (others[i]) u_home.probe(others[i], i == 1);
  /*verilator unroll_disable*/
  foreach (others[i]) wait_snoop_queued(others[i], what);
  free_reads();
  first_snoop = seen_snoops.size();
  if (offset < 0) begin
    fire_snoops();
    idle_cycles(-offset);
    release_read(z, what);
  end else begin
    release_read(z, what);
    idle_cycles(offset);
    fire_snoops();
  end
  waited = 0;
  while (comp_ack_of(z, start) < 0 || u_core.outstanding_count() != 0) begin
    next_cycle();
    if (++waited > 400) fail($sformatf("%s: the load of line 0x%h or its COMP_ACK did not come in 400 cycles", what, z));
  end
  idle_cycles(8);
  fill = fill_of(z, start);
  if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE) begin
    fail($sformatf("%s: setup: line 0x%h was not filled E without error", what, z));
  end
  if (seen_snoops.size() < first_snoop + 3) fail($sformatf("%s: setup: the three snoops were not sent", what));
  if (longint'(seen_snoops[first_snoop].at) - longint'(seen_fills[fill].at) != longint'(offset)) begin
    fail($sformatf("%s: setup: the first snoop came in cycle %0d, the fill in cycle %0d", what,
                   seen_snoops[first_snoop].at, seen_fills[fill].at));
  end
  if (aborts_since(start) != 0) fail($sformatf("%s: the transaction aborted before the peer's store", what));

  // seven written lines and z hit, so the eighth way no longer holds x
  /*verilator unroll_disable*/
  foreach (written[i]) reads.push_back(u_home.reads_of(written[i]));
  reads.push_back(u_home.reads_of(z));
  /*verilator unroll_disable*/
  foreach (written[i]) u_core.load(dw_at(written[i], 7));
  u_core.load(dw_at(z, 7));
  wait_fabric_quiet(what);
  /*verilator unroll_disable*/
  foreach (written[i]) if (u_home.reads_of(written[i]) != reads[i]) fail($sformatf("%s: setup: written line 0x%h left the set", what, written[i]));
  if (u_home.reads_of(z) != reads[7]) fail($sformatf("%s: setup: line 0x%h was not installed", what, z));
  if (aborts_since(start) != 0) fail($sformatf("%s: the transaction aborted before the peer's store", what));
  info($sformatf("%s: fill of line 0x%h in cycle %0d, snoops in cycles %0d to %0d, read line 0x%h evicted", what, z,
                 seen_fills[fill].at, seen_snoops[first_snoop].at, seen_snoops[first_snoop+2].at, x));

  // a peer writes the evicted read line
  peer_start = cycle;
  u_peer1.store(dw_at(x, 2), 8'hff, 1'b1);
  wait_snoop_answered(x, peer_start, what);
  snoop = snoop_since(x, peer_start);
  if (seen_snoops[snoop].op != SnpInval || !seen_snoops[snoop].req_tx) fail($sformatf("%s: setup: the peer's store sent no SNP_INVAL with req_tx", what));
  if (seen_snoops[snoop].state != MesiI || seen_snoops[snoop].data) begin
    fail($sformatf("%s: SNP_INVAL of the evicted read line answered %s with data %0d, expected I without data", what,
                   seen_snoops[snoop].state.name(), seen_snoops[snoop].data));
  end
  wait_abort_raised(peer_start, 400, what);
  check_abort_bound(snoop, first_abort_since(peer_start), what);
  hold_abort_report(1'b0);
  settle_all();
  expect_one_abort(start, CauseConflict, what);
  read_register(RegLastAbortLine, last_line);
  if (last_line != 32'(x)) fail($sformatf("%s: LAST_ABORT_LINE reads %08h for line 0x%h", what, last_line, x));
endtask

task automatic test_sig_victim_tag_race();
  need_sig_build();
  /*verilator unroll_disable*/
  for (int offset = -4; offset <= 4; offset++) begin
    sig_victim_case(offset, $sformatf("snoops %0d cycles from the fill", offset));
  end
  finish_test();
endtask

// Stores to an absent line wait on one RD_UNIQUE, whose fill returns with its error bit set. Each
// dropped store-buffer entry counts once in STORE_DROPS, however many stores merged into it.
typedef struct {
  int unsigned dw;
  logic [7:0]  be;
} drop_store_t;

task automatic store_drop_case(line_t y, drop_store_t stores[$], int unsigned entries, string what,
                               output logic [ApbDataWidth-1:0] drops);
  longint unsigned start;
  longint unsigned at;
  longint unsigned accepted;
  logic [ApbDataWidth-1:0] errors;
  int control;
  int fill;
  int first_store;
  int waited;

  clear_counters(at);
  start = cycle;
  control = seen_ctrl.size();
  accepted = u_core.stores_accepted;
  first_store = u_core.store_log.size();
  u_home.forced_errors.push_back(y);
  hold_reads();
  /*verilator unroll_disable*/
  foreach (stores[i]) u_core.store(dw_at(y, stores[i].dw), stores[i].be);
  u_core.control(CtrlFence);

  // every entry has looked up its line before the fill comes
  wait_req(y, ReqRdUnique, start, what);
  waited = 0;
  while (seen_ctrl.size() <= control) begin
    next_cycle();
    if (++waited > 400) fail($sformatf("%s: the fence was not accepted in 400 cycles", what));
  end
  idle_cycles(40);
  if (seen_ctrl[control].done) fail($sformatf("%s: the fence was answered before the fill", what));
  free_reads();
  release_read(y, what);
  wait_ctrl_done(control + 1, what);
  settle_all();

  expect_ctrl(control, CtrlFence, StatusOk, 0, CauseNone, 8'h00, what);
  if (u_core.stores_accepted != accepted + 64'(stores.size())) fail($sformatf("%s: setup: not every store was accepted", what));
  fill = fill_of(y, start);
  if (fill < 0 || !seen_fills[fill].error) fail($sformatf("%s: setup: the fill of line 0x%h carried no error", what, y));
  if (seen_ctrl[control].answered < seen_fills[fill].at) fail($sformatf("%s: the fence was answered before the errored fill", what));
  if (comp_ack_of(y, start) < 0) fail($sformatf("%s: no COMP_ACK for the errored fill", what));
  if (count_reqs(y, ReqRdUnique, start) != 1) begin
    fail($sformatf("%s: setup: %0d RD_UNIQUE of the line, so not every store waited on the errored fill", what,
                   count_reqs(y, ReqRdUnique, start)));
  end
  read_register(RegFillErrors, errors);
  if (errors != 1) fail($sformatf("%s: FILL_ERRORS reads %0d after one errored fill", what, errors));
  read_register(RegStoreDrops, drops);
  info($sformatf("%s: stores accepted in cycles %0d to %0d, errored fill in cycle %0d, fence answered in cycle %0d, STORE_DROPS %0d, expected %0d",
                 what, u_core.store_log[first_store].accepted, u_core.store_log[$].accepted, seen_fills[fill].at,
                 seen_ctrl[control].answered, drops, entries));
endtask

task automatic test_store_drops_entries();
  drop_store_t stores[$];
  logic [ApbDataWidth-1:0] drops;
  string wrong;
  string what;
  tx_start();
  wrong = "";

  // one full doubleword in each of two to four rows
  /*verilator unroll_disable*/
  for (int unsigned rows = 2; rows <= 4; rows++) begin
    what = $sformatf("stores to %0d rows of one line", rows);
    stores.delete();
    /*verilator unroll_disable*/
    for (int unsigned row = 0; row < rows; row++) stores.push_back('{dw: 2 * row + row % 2, be: 8'hff});
    store_drop_case(set_line(44 + rows, 3), stores, rows, what, drops);
    if (drops != rows) wrong = {wrong, $sformatf(" %s read %0d, expected %0d;", what, drops, rows)};
  end

  // three stores merged into one entry, its mask left partial
  what = "three stores merged into one row";
  stores = '{'{dw: 4, be: 8'hff}, '{dw: 5, be: 8'h0f}, '{dw: 4, be: 8'h3c}};
  store_drop_case(set_line(49, 3), stores, 1, what, drops);
  if (drops != 1) wrong = {wrong, $sformatf(" %s read %0d, expected 1;", what, drops)};

  if (wrong != "") fail($sformatf("STORE_DROPS:%s", wrong));
  finish_test();
endtask

// Eight E lines of one set are loaded after a reset, x (tag 0) left least recently used, and a
// load of a ninth line z misses. Counted from the cycle in which z's fill arrives, a partial store
// to x is accepted store_offset cycles away and a probe of x snoop_offset cycles away. The fill
// must take x's way, unless the snoop is answered with data before x can be chosen: a way whose
// snoop data is still to be read is never a victim, so z then takes another way. Snoop data is
// checked byte by byte by the reference model, so it must be x's own value with or without the
// store, and a peer that reads x afterwards must find the store.
typedef struct {
  int cases;
  int evicted;
  int snoop_first;
  int upgrade_first;
  int with_data;
  int without_data;
  int written_back;
  int refetched;
} victim_snoop_tally_t;

// A store accepted 13 or more cycles ahead of the fill closes after eight cycles and is written
// before the victim choice, which makes x most recently used. Such a store is fenced, and three
// loads behind the fence point the pseudo-LRU tree at x again before the fill arrives.
localparam int VictimDrainedAhead = -13;
localparam int VictimRetouchAt = -5;

task automatic release_held_reads();
  free_reads();
  /*verilator unroll_disable*/
  for (int s = 0; s < $size(u_home.slots); s++) begin
    if (u_home.slots[s].valid && u_home.slots[s].agent == AgentDut && u_home.slots[s].phase.name() == "PhaseGrant") begin
      u_home.slots[s].ready_at = cycle;
    end
  end
endtask

// +store_offset, +snoop_offset and +snoop_inval narrow a sweep
function automatic bit in_sweep(int store_offset, int snoop_offset, int kind);
  int only;
  if ($value$plusargs("store_offset=%d", only) && only != store_offset) return 1'b0;
  if ($value$plusargs("snoop_offset=%d", only) && only != snoop_offset) return 1'b0;
  if ($value$plusargs("snoop_inval=%d", only) && only != kind) return 1'b0;
  return 1'b1;
endfunction

// With every later read still held, the other lines of the set and the incoming line are loaded,
// and a line that misses has left the set. When none misses, the fill took the victim's way.
// Otherwise the victim's snoop must have been answered with data, or SNP_SHARED must have left
// the victim S without data and its store must have sent RD_UNIQUE for it, whose MSHR keeps the
// way from victim choice. Exactly one other line must have left, and after SNP_SHARED the victim
// must still hit.
task automatic check_victim_way(line_t victim, line_t lines[$], line_t incoming, int snoop, string what,
                                output string outcome, inout string unreached, inout string wrong);
  int unsigned reads[$];
  longint unsigned start;
  int gone;
  int load;
  string missing;

  /*verilator unroll_disable*/
  foreach (lines[i]) reads.push_back(u_home.reads_of(lines[i]));
  reads.push_back(u_home.reads_of(incoming));
  /*verilator unroll_disable*/
  foreach (lines[i]) u_core.load(dw_at(lines[i], 2));
  u_core.load(dw_at(incoming, 2));
  idle_cycles(40);
  gone = 0;
  missing = "";
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    if (u_home.reads_of(lines[i]) != reads[i]) begin
      gone++;
      missing = {missing, $sformatf(" 0x%h", lines[i])};
    end
  end
  if (u_home.reads_of(incoming) != reads[7]) missing = {missing, $sformatf(" 0x%h", incoming)};
  outcome = "victim evicted";
  if (missing == "") return;
  outcome = "another line evicted";
  if (!seen_snoops[snoop].data && seen_snoops[snoop].op == SnpShared && seen_snoops[snoop].state == MesiS &&
      count_reqs(victim, ReqRdUnique, seen_snoops[snoop].at) != 0) begin
    outcome = "upgrade first";
  end else if (!seen_snoops[snoop].data) begin
    unreached = {unreached, $sformatf(" %s: line%s left the set instead of 0x%h, whose snoop was answered %s without data%s;", what,
                                      missing, victim, seen_snoops[snoop].state.name(),
                                      either(count_reqs(victim, ReqRdUnique, seen_snoops[snoop].at) != 0,
                                             $sformatf(" and whose RD_UNIQUE was sent in cycle %0d",
                                                       first_req_at(victim, ReqRdUnique, seen_snoops[snoop].at)), ""))};
    return;
  end

  // snoop first, or the upgrade after SNP_SHARED first
  if (outcome != "upgrade first") outcome = "snoop first";
  if (gone != 1 || u_home.reads_of(incoming) != reads[7]) begin
    wrong = {wrong, $sformatf(" %s: %s for 0x%h, then line%s left the set, expected one other line;",
                              what, outcome, victim, missing)};
  end
  if (seen_snoops[snoop].op == SnpShared) begin
    start = cycle;
    u_core.load(dw_at(victim, 4));
    idle_cycles(20);
    load = latest_load(dw_at(victim, 4));
    if (load < 0 || u_core.load_log[load].accepted < start || u_core.load_log[load].error ||
        count_reqs(victim, ReqRdShared, start) != 0) begin
      wrong = {wrong, $sformatf(" %s: line 0x%h answered SNP_SHARED (%s) and missed afterwards;", what, victim, outcome)};
    end
  end
endtask

// One fill at a time, so tag t takes way (set + t) mod 8, and every line must be granted E.
task automatic load_set_exclusive(line_t victim, line_t lines[$], string what);
  longint unsigned start;
  int fill;
  start = cycle;
  u_core.load(dw_at(victim, 0));
  wait_idle();
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    u_core.load(dw_at(lines[i], 0));
    wait_idle();
  end
  fill = fill_of(victim, start);
  if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE) fail($sformatf("%s: setup: line 0x%h was not granted E", what, victim));
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    fill = fill_of(lines[i], start);
    if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE) begin
      fail($sformatf("%s: setup: line 0x%h was not granted E", what, lines[i]));
    end
  end
endtask

task automatic victim_store_snoop_case(int unsigned set, int store_offset, int snoop_offset, bit inval, string what,
                                       inout victim_snoop_tally_t tally, inout string unreached, inout string wrong);
  line_t x;
  line_t z;
  line_t lines[$];
  line_t touches[$];
  int unsigned x_way;
  longint unsigned start;
  longint unsigned beats;
  int first_store;
  int fill;
  int snoop;
  int load;
  int waited;
  int count;
  int step;
  int uniques;
  int write_backs;
  string outcome;
  string first;

  x = set_line(set, 0);
  z = set_line(set, 8);
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) lines.push_back(set_line(set, tag));
  x_way = set % 8;
  touches = '{set_line(set, (8 + touch_order(x_way, 0) - x_way) % 8), set_line(set, (8 + touch_order(x_way, 1) - x_way) % 8),
              set_line(set, (8 + touch_order(x_way, 3) - x_way) % 8)};
  tx_start();
  fixed_fill_latency(20);

  load_set_exclusive(x, lines, what);
  make_least_recent(set, x_way);

  // z misses with its fill held, and the probe of x waits
  start = cycle;
  hold_reads();
  u_core.load(dw_at(z, 3));
  wait_req(z, ReqRdShared, start, what);
  arm_probe(x, inval, what);
  first_store = u_core.store_log.size();
  beats = u_home.dut_snoop_data;

  // A store, a load, a released read and a fired snoop all reach the port two cycles after the
  // call, so step 16 is two cycles ahead of the fill.
  /*verilator unroll_disable*/
  for (step = 0; step <= 24; step++) begin
    if (step == 16 + store_offset) begin
      u_core.store(dw_at(x, 2), 8'h3c);
      if (store_offset <= VictimDrainedAhead) u_core.control(CtrlFence);
    end
    if (store_offset <= VictimDrainedAhead && step >= 16 + VictimRetouchAt && step < 19 + VictimRetouchAt) begin
      u_core.load(dw_at(touches[step - 16 - VictimRetouchAt], 5));
    end
    if (step == 16) release_read(z, what);
    if (step == 16 + snoop_offset) fire_snoops();
    next_cycle();
  end

  // snoop answered, z installed, and time for the store to drain or miss
  waited = 0;
  while (snoop_since(x, start) < 0 || !seen_snoops[snoop_since(x, start)].answered || comp_ack_of(z, start) < 0 ||
         u_core.outstanding_count() != 0 || u_core.store_log.size() == first_store) begin
    next_cycle();
    if (++waited > 400) fail($sformatf("%s: the snoop, the fill of line 0x%h or the store did not complete in 400 cycles", what, z));
  end
  idle_cycles(48);

  fill = fill_of(z, start);
  snoop = snoop_since(x, start);
  if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE) fail($sformatf("%s: setup: line 0x%h was not granted E", what, z));
  if (seen_snoops[snoop].op != (inval ? SnpInval : SnpShared)) fail($sformatf("%s: setup: the probe sent %s", what, seen_snoops[snoop].op.name()));
  if (longint'(u_core.store_log[first_store].accepted) - longint'(seen_fills[fill].at) != longint'(store_offset) ||
      longint'(seen_snoops[snoop].at) - longint'(seen_fills[fill].at) != longint'(snoop_offset)) begin
    unreached = {unreached, $sformatf(" %s: store in cycle %0d, snoop in cycle %0d, fill in cycle %0d;", what,
                                      u_core.store_log[first_store].accepted, seen_snoops[snoop].at, seen_fills[fill].at)};
  end

  if (store_offset <= VictimDrainedAhead) begin
    /*verilator unroll_disable*/
    foreach (touches[i]) begin
      load = latest_load(dw_at(touches[i], 5));
      if (load < 0 || u_core.load_log[load].accepted < start || u_core.load_log[load].accepted >= seen_fills[fill].at) begin
        unreached = {unreached, $sformatf(" %s: the load of line 0x%h behind the fence was not accepted ahead of the fill;", what,
                                          touches[i])};
      end
    end
  end

  check_victim_way(x, lines, z, snoop, what, outcome, unreached, wrong);
  uniques = count_reqs(x, ReqRdUnique, start);
  write_backs = count_reqs(x, ReqWrBack, start);
  release_held_reads();
  settle_all();

  // every announced data beat reached the reference model
  if (u_home.dut_snoop_data - beats != longint'(seen_snoops[snoop].data)) begin
    fail($sformatf("%s: %0d snoop data beats taken, SNP_RSP announced %0d", what, u_home.dut_snoop_data - beats,
                   seen_snoops[snoop].data));
  end

  // the store reaches a peer, and no stored byte is left in the core
  peer_holds_stores(1, x, first_store, what);
  count = tb_model_pkg::certain_pending(first);
  if (count != 0) fail($sformatf("%s: %0d stored bytes never left the core, first %s", what, count, first));

  tally.cases++;
  if (outcome == "snoop first") tally.snoop_first++;
  if (outcome == "upgrade first") tally.upgrade_first++;
  if (outcome == "victim evicted") tally.evicted++;
  if (seen_snoops[snoop].data) tally.with_data++;
  else tally.without_data++;
  if (write_backs != 0) tally.written_back++;
  if (uniques != 0) tally.refetched++;
  info($sformatf("%s: fill in cycle %0d, answered %s %s data, %s, x written back %0d, RD_UNIQUE of x %0d", what,
                 seen_fills[fill].at, seen_snoops[snoop].state.name(), either(seen_snoops[snoop].data, "with", "without"),
                 outcome, write_backs, uniques));
endtask

task automatic test_victim_store_snoop();
  victim_snoop_tally_t tally;
  string unreached;
  string wrong;
  string what;
  int index;
  tally = '{default: 0};
  unreached = "";
  wrong = "";
  /*verilator unroll_disable*/
  for (int store_offset = -16; store_offset <= 2; store_offset++) begin
    /*verilator unroll_disable*/
    for (int snoop_offset = -1; snoop_offset <= 8; snoop_offset++) begin
      /*verilator unroll_disable*/
      for (int kind = 0; kind < 2; kind++) begin
        if (!in_sweep(store_offset, snoop_offset, kind)) continue;
        index = 2 * (10 * (store_offset + 16) + snoop_offset + 1) + kind;
        what = $sformatf("store %0d, %s %0d", store_offset, either(kind != 0, "SNP_INVAL", "SNP_SHARED"), snoop_offset);
        victim_store_snoop_case(32'(index) % NumSets, store_offset, snoop_offset, kind != 0, what, tally, unreached, wrong);
      end
    end
  end
  info($sformatf("%0d cases: x evicted %0d, snoop first %0d, upgrade first %0d; snoop answered with data %0d, without data %0d; x written back %0d, store fetched x again %0d",
                 tally.cases, tally.evicted, tally.snoop_first, tally.upgrade_first, tally.with_data, tally.without_data, tally.written_back,
                 tally.refetched));
  if (tally.cases == 0) fail("no offset pair was run");
  if (unreached != "") fail($sformatf("setup not reached:%s", unreached));
  if (wrong != "") fail($sformatf("victim choice:%s", wrong));
  finish_test();
endtask

// v (tag 0 of a set) is E and least recently used, x is M in the next set, and a load of a ninth
// line n of v's set misses with its fill held. Counted from the cycle in which n's fill arrives, a
// partial store to v is accepted store_offset cycles away, the snoop of x one cycle before
// snoop_offset and the snoop of v at snoop_offset, both of one kind. The snoop data port is then
// still reading x when v's snoop is compared. The checks are those of victim_store_snoop.
task automatic victim_judge_snoop_case(int unsigned set, int store_offset, int snoop_offset, bit inval, string what,
                                       inout victim_snoop_tally_t tally, inout string unreached, inout string wrong);
  line_t v;
  line_t x;
  line_t n;
  line_t lines[$];
  int unsigned v_way;
  longint unsigned start;
  longint unsigned beats;
  int first_store;
  int fill;
  int snoop;
  int other;
  int waited;
  int count;
  int step;
  int uniques;
  int write_backs;
  string outcome;
  string first;

  v = set_line(set, 0);
  n = set_line(set, 8);
  x = set_line((set + 1) % NumSets, 0);
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) lines.push_back(set_line(set, tag));
  v_way = set % 8;
  tx_start();
  fixed_fill_latency(20);

  load_set_exclusive(v, lines, what);
  make_least_recent(set, v_way);

  // x made M by a store miss
  start = cycle;
  u_core.store(dw_at(x, 2), 8'hff);
  u_core.control(CtrlFence);
  wait_idle();
  expect_ctrl(seen_ctrl.size() - 1, CtrlFence, StatusOk, 0, CauseNone, 8'h00, what);
  fill = fill_of(x, start);
  if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE || count_reqs(x, ReqRdUnique, start) != 1) begin
    fail($sformatf("%s: setup: the store miss of line 0x%h was not granted E", what, x));
  end

  // n misses with its fill held, and the snoops of x and v wait in that order
  start = cycle;
  hold_reads();
  u_core.load(dw_at(n, 3));
  wait_req(n, ReqRdShared, start, what);
  arm_probe(x, inval, what);
  arm_probe(v, inval, what);
  first_store = u_core.store_log.size();
  beats = u_home.dut_snoop_data;

  // step 16 is two cycles ahead of the fill, as in victim_store_snoop
  /*verilator unroll_disable*/
  for (step = 0; step <= 24; step++) begin
    if (step == 16 + store_offset) u_core.store(dw_at(v, 6), 8'hff);
    if (step == 16) release_read(n, what);
    if (step == 15 + snoop_offset) fire_snoops();
    next_cycle();
  end

  // both snoops answered, n installed, and time for the store to drain or miss
  waited = 0;
  while (snoop_since(v, start) < 0 || !seen_snoops[snoop_since(v, start)].answered || snoop_since(x, start) < 0 ||
         !seen_snoops[snoop_since(x, start)].answered || comp_ack_of(n, start) < 0 || u_core.outstanding_count() != 0 ||
         u_core.store_log.size() == first_store) begin
    next_cycle();
    if (++waited > 400) fail($sformatf("%s: the snoops, the fill of line 0x%h or the store did not complete in 400 cycles", what, n));
  end
  idle_cycles(48);

  fill = fill_of(n, start);
  snoop = snoop_since(v, start);
  other = snoop_since(x, start);
  if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE) fail($sformatf("%s: setup: line 0x%h was not granted E", what, n));
  if (seen_snoops[snoop].op != (inval ? SnpInval : SnpShared) || seen_snoops[other].op != seen_snoops[snoop].op) begin
    fail($sformatf("%s: setup: the probes sent %s and %s", what, seen_snoops[other].op.name(), seen_snoops[snoop].op.name()));
  end
  if (longint'(u_core.store_log[first_store].accepted) - longint'(seen_fills[fill].at) != longint'(store_offset) ||
      longint'(seen_snoops[other].at) + 1 != longint'(seen_snoops[snoop].at) ||
      longint'(seen_snoops[snoop].at) - longint'(seen_fills[fill].at) != longint'(snoop_offset)) begin
    unreached = {unreached, $sformatf(" %s: store in cycle %0d, snoops of x and v in cycles %0d and %0d, fill in cycle %0d;", what,
                                      u_core.store_log[first_store].accepted, seen_snoops[other].at, seen_snoops[snoop].at,
                                      seen_fills[fill].at)};
  end
  if (!seen_snoops[other].data) unreached = {unreached, $sformatf(" %s: the snoop of x carried no data;", what)};

  check_victim_way(v, lines, n, snoop, what, outcome, unreached, wrong);
  uniques = count_reqs(v, ReqRdUnique, start);
  write_backs = count_reqs(v, ReqWrBack, start);
  release_held_reads();
  settle_all();

  // every announced data beat reached the reference model
  if (u_home.dut_snoop_data - beats != longint'(seen_snoops[other].data) + longint'(seen_snoops[snoop].data)) begin
    fail($sformatf("%s: %0d snoop data beats taken, SNP_RSP announced %0d", what, u_home.dut_snoop_data - beats,
                   int'(seen_snoops[other].data) + int'(seen_snoops[snoop].data)));
  end

  // the store reaches a peer, and no stored byte is left in the core
  peer_holds_stores(1, v, first_store, what);
  count = tb_model_pkg::certain_pending(first);
  if (count != 0) fail($sformatf("%s: %0d stored bytes never left the core, first %s", what, count, first));

  tally.cases++;
  if (outcome == "snoop first") tally.snoop_first++;
  if (outcome == "upgrade first") tally.upgrade_first++;
  if (outcome == "victim evicted") tally.evicted++;
  if (seen_snoops[snoop].data) tally.with_data++;
  else tally.without_data++;
  if (write_backs != 0) tally.written_back++;
  if (uniques != 0) tally.refetched++;
  info($sformatf("%s: fill in cycle %0d, v answered %s %s data, %s, v written back %0d, RD_UNIQUE of v %0d", what,
                 seen_fills[fill].at, seen_snoops[snoop].state.name(), either(seen_snoops[snoop].data, "with", "without"),
                 outcome, write_backs, uniques));
endtask

task automatic test_victim_judge_snoop();
  victim_snoop_tally_t tally;
  string unreached;
  string wrong;
  string what;
  int index;
  tally = '{default: 0};
  unreached = "";
  wrong = "";
  /*verilator unroll_disable*/
  for (int store_offset = -10; store_offset <= 6; store_offset++) begin
    /*verilator unroll_disable*/
    for (int snoop_offset = -2; snoop_offset <= 6; snoop_offset++) begin
      /*verilator unroll_disable*/
      for (int kind = 0; kind < 2; kind++) begin
        if (!in_sweep(store_offset, snoop_offset, kind)) continue;
        index = 2 * (9 * (store_offset + 10) + snoop_offset + 2) + kind;
        what = $sformatf("store %0d, %s %0d", store_offset, either(kind != 0, "SNP_INVAL", "SNP_SHARED"), snoop_offset);
        victim_judge_snoop_case(32'(index) % NumSets, store_offset, snoop_offset, kind != 0, what, tally, unreached, wrong);
      end
    end
  end
  info($sformatf("%0d cases: v evicted %0d, snoop first %0d, upgrade first %0d; v answered with data %0d, without data %0d; v written back %0d, store fetched v again %0d",
                 tally.cases, tally.evicted, tally.snoop_first, tally.upgrade_first, tally.with_data, tally.without_data, tally.written_back,
                 tally.refetched));
  if (tally.cases == 0) fail("no offset pair was run");
  if (unreached != "") fail($sformatf("setup not reached:%s", unreached));
  if (wrong != "") fail($sformatf("victim choice:%s", wrong));
  finish_test();
endtask

`ADL_TEST(tx_upgrade_fill_touch, test_tx_upgrade_fill_touch())
`ADL_TEST(sig_victim_tag_race, test_sig_victim_tag_race())
`ADL_TEST(store_drops_entries, test_store_drops_entries())
`ADL_TEST(victim_store_snoop, test_victim_store_snoop())
`ADL_TEST(victim_judge_snoop, test_victim_judge_snoop())
