// data beats of the lines under watch
typedef struct {
  bit              snoop;
  line_t           line;
  line_data_t      data;
  longint unsigned at;
} evict_beat_t;

bit          evict_watch = 1'b0;
evict_beat_t evict_beats[$];
line_t       evict_snoop_line[int];
line_t       evict_wb_line[int];

always @(posedge clk) begin
  if (rst_n && evict_watch) begin
    if (snp_valid) evict_snoop_line[int'(snp.id)] = snp.addr;
    if (req_valid && (req.op == ReqWrBack || req.op == ReqWrClean)) evict_wb_line[int'(req.id)] = req.addr;
    if (dat_valid) begin
      evict_beats.push_back('{snoop: dat.op == DatSnoop,
                              line: (dat.op == DatSnoop) ? evict_snoop_line[int'(dat.id)] : evict_wb_line[int'(dat.id)],
                              data: dat.data, at: cycle});
    end
  end
end

function automatic int beat_of(line_t line, bit snoop, longint unsigned from);
  /*verilator unroll_disable*/
  foreach (evict_beats[i]) if (evict_beats[i].line == line && evict_beats[i].snoop == snoop && evict_beats[i].at >= from) return i;
  return -1;
endfunction

function automatic int req_of(line_t line, adl_req_op_e op, longint unsigned from);
  /*verilator unroll_disable*/
  foreach (seen_reqs[i]) if (seen_reqs[i].line == line && seen_reqs[i].op == op && seen_reqs[i].at >= from) return i;
  return -1;
endfunction

function automatic int ack_of(line_t line, longint unsigned from);
  /*verilator unroll_disable*/
  foreach (seen_acks[i]) if (seen_acks[i].line == line && seen_acks[i].at >= from) return i;
  return -1;
endfunction

function automatic longint event_at(int index, longint unsigned at);
  return (index >= 0) ? longint'(at) : -1;
endfunction

// rows of a line that equal the same rows of another line
function automatic string shared_rows(line_data_t data, line_t other, line_data_t other_data);
  string text;
  text = "";
  /*verilator unroll_disable*/
  for (int row = 0; row < RowsPerLine; row++) begin
    if (data[RowBits*row+:RowBits] == other_data[RowBits*row+:RowBits]) text = {text, $sformatf(" row %0d is that of line 0x%h,", row, other)};
  end
  return text;
endfunction

// The beat must carry one of the values x may hold. Returns whether it carried the store.
function automatic bit check_beat(int beat, string kind, line_t x, line_data_t base_x, line_data_t stored_x,
                                  line_t z, bit need_store, string what);
  line_data_t data;
  if (beat < 0) fail($sformatf("%s: no %s beat of line 0x%h", what, kind, x));
  data = evict_beats[beat].data;
  if (data == stored_x) return 1'b1;
  if (data == base_x && !need_store) return 1'b0;
  fail($sformatf("%s: %s of line 0x%h in cycle %0d is %s:%s first differing byte %0d", what, kind, x, evict_beats[beat].at,
                 need_store ? "not x with its store" : "neither x with nor x without the store",
                 shared_rows(data, z, u_home.l2_line(z)), tb_model_pkg::first_difference(x, data)));
  return 1'b0;
endfunction

// refetches come back after a fixed time, so a later refill cannot pass for the fill under test
localparam int unsigned EvictRefetchLatency = 40;

// cycles from the start of a schedule to the fill
localparam int unsigned EvictLead = 20;

localparam logic [7:0] EvictStoreMask = 8'h3c;

typedef enum int {
  VictimDirty,
  VictimTxStore,
  VictimReadSet
} evict_mode_e;

typedef struct {
  int trials;
  int way_taken;
  int other_way;
  int written_back;
  int in_line;
  int in_entry;
  int after_ack;
  int carried;
  int refetched;
  int committed;
  int aborted;
} evict_tally_t;

// A line x and seven dirty lines of one set fill its eight ways after a reset, x in way
// (set mod 8) and least recently used. A ninth line z of the set misses and its fill is held.
// A partial store to x is accepted store_offset cycles from the fill of z (before it), while
// loads of another line of x's way run, and a snoop of x is accepted snoop_offset cycles from
// that fill.
// VictimDirty: x is M from a full store and the store is plain. VictimTxStore: x is E and the
// store belongs to a transaction that begins after the miss. VictimReadSet (adl-sig): the
// transaction reads x and the seven others before the miss, so every way has R and x is E.
task automatic victim_snoop_trial(int unsigned set, evict_mode_e mode, bit inval, bit req_tx, int snoop_offset,
                                  int store_offset, string what, inout evict_tally_t tally);
  line_t x;
  line_t z;
  line_t busy_line;
  line_t others[$];
  line_t other_victim;
  line_data_t base_x;
  line_data_t stored_x;
  int unsigned way;
  int unsigned txn;
  longint unsigned start;
  longint unsigned fill_at;
  longint unsigned first_other;
  longint unsigned snoop_at;
  int first_store;
  int control;
  int fill;
  int snoop;
  int write_back;
  int ack;
  int upgrade;
  int refill;
  int index;
  bit tx;
  bit carried;
  bit missed;
  tx_outcome_e outcome;
  adl_cause_e cause;

  tx = mode != VictimDirty;
  apply_reset(2);
  wait_block_ready();
  fixed_fill_latency(EvictRefetchLatency);
  way = set % 8;
  x = set_line(set, 0);
  z = set_line(set, 8);
  busy_line = set_line((set + 8) % NumSets, 0);
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) others.push_back(set_line(set, tag));

  // one fill at a time, so tag t takes way (set + t) mod 8
  if (mode == VictimDirty) u_core.store(dw_at(x, 7));
  else u_core.load(dw_at(x, 7));
  u_core.control(CtrlFence);
  wait_idle();
  /*verilator unroll_disable*/
  foreach (others[i]) begin
    u_core.store(dw_at(others[i], 7), random_be());
    u_core.control(CtrlFence);
    wait_idle();
  end
  u_core.load(dw_at(busy_line, 0));
  wait_idle();
  base_x = golden_line(x);

  // x least recently used, read first by the transaction in VictimReadSet
  start = cycle;
  control = seen_ctrl.size();
  txn = 0;
  if (mode == VictimReadSet) begin
    u_core.control(CtrlBegin);
    txn = u_core.program_txn;
    u_core.load(dw_at(x, 5));
  end
  make_least_recent(set, way);

  // the miss to z held, then the transaction of VictimTxStore
  hold_reads();
  u_core.load(dw_at(z, 3));
  wait_req(z, ReqRdShared, start, what);
  if (mode == VictimTxStore) begin
    u_core.control(CtrlBegin);
    txn = u_core.program_txn;
  end
  if (tx) begin
    wait_ctrl_done(control + 1, what);
    expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  end

  // the snoop of x queued at the home node
  u_home.hold_snoops = 1'b1;
  u_home.probe(x, inval, req_tx);
  wait_snoop_queued(x, what);
  evict_beats.delete();
  evict_watch = 1'b1;

  // store, fill and snoop at their cycles
  first_store = u_core.store_log.size();
  fill_at = cycle + 64'(EvictLead);
  snoop_at = fill_at + 64'(longint'(snoop_offset));
  while (cycle < snoop_at + 4) begin
    next_cycle();
    if (cycle + 2 == fill_at + 64'(longint'(store_offset))) begin
      u_core.store(dw_at(x, 2), EvictStoreMask);
      /*verilator unroll_disable*/
      for (int i = 0; i < 40; i++) u_core.load(dw_at(busy_line, (3 * i) % 8));
    end
    if (cycle + 2 == fill_at) begin
      fixed_fill_latency(EvictRefetchLatency);
      release_read(z, what);
    end
    if (cycle + 2 == snoop_at) fire_snoops();
  end
  wait_snoop_answered(x, start, what);
  fill = fill_of(z, start);
  snoop = snoop_since(x, start);
  if (u_core.store_log.size() != first_store + 1) fail($sformatf("%s: setup: the store to x was not accepted", what));
  if (fill < 0 || seen_fills[fill].state != MesiE || seen_fills[fill].error) fail($sformatf("%s: setup: z was not filled E", what));
  if (seen_fills[fill].at != fill_at) begin
    fail($sformatf("%s: setup: the fill of z came in cycle %0d, planned for %0d", what, seen_fills[fill].at, fill_at));
  end
  if (u_core.store_log[first_store].accepted != fill_at + 64'(longint'(store_offset))) begin
    fail($sformatf("%s: setup: the store was accepted %0d cycles from the fill, planned %0d", what,
                   longint'(u_core.store_log[first_store].accepted) - longint'(fill_at), store_offset));
  end
  if (seen_snoops[snoop].at != snoop_at) begin
    fail($sformatf("%s: setup: the snoop was accepted %0d cycles from the fill, planned %0d", what,
                   longint'(seen_snoops[snoop].at) - longint'(fill_at), snoop_offset));
  end

  // the refetch of x, then the end of the transaction
  if (tx) begin
    wait_fabric_quiet(what);
    u_core.control(CtrlCommit);
  end
  u_core.control(CtrlFence);
  settle_all();
  evict_watch = 1'b0;
  outcome = TxRunning;
  cause = CauseNone;
  if (tx) begin
    if (!tb_model_pkg::tx_log.exists(txn)) fail($sformatf("%s: transaction %0d not logged", what, txn));
    outcome = tb_model_pkg::tx_log[txn].outcome;
    cause = tb_model_pkg::tx_log[txn].cause;
    if (outcome == TxCommitted) tally.committed++;
    else if (outcome == TxAborted) tally.aborted++;
    else fail($sformatf("%s: the transaction did not end (%s)", what, outcome.name()));
  end

  // port events of x and of the other lines
  refill = fill_of(x, seen_snoops[snoop].at);
  write_back = req_of(x, ReqWrBack, start);
  ack = ack_of(x, start);
  upgrade = req_of(x, ReqRdUnique, start);
  first_other = 0;
  other_victim = '0;
  /*verilator unroll_disable*/
  foreach (others[i]) begin
    index = req_of(others[i], ReqWrBack, start);
    if (index < 0) index = req_of(others[i], ReqWrClean, start);
    if (index >= 0 && (first_other == 0 || seen_reqs[index].at < first_other)) begin
      first_other = seen_reqs[index].at;
      other_victim = others[i];
    end
  end
  stored_x = with_stores(x, base_x, first_store);
  info($sformatf({"%s: store %0d, fill %0d, snoop %0d answered %s data %0d in %0d; WR_BACK x %0d, WB_ACK x %0d,",
                  " RD_UNIQUE x %0d, refill x %0d, first other write-back %0d, COMP_ACK z %0d, transaction %s %s"}, what,
                 u_core.store_log[first_store].accepted, fill_at, seen_snoops[snoop].at,
                 seen_snoops[snoop].state.name(), seen_snoops[snoop].data, seen_snoops[snoop].answered_at,
                 event_at(write_back, (write_back >= 0) ? seen_reqs[write_back].at : 0),
                 event_at(ack, (ack >= 0) ? seen_acks[ack].at : 0),
                 event_at(upgrade, (upgrade >= 0) ? seen_reqs[upgrade].at : 0),
                 event_at(refill, (refill >= 0) ? seen_fills[refill].at : 0), event_at((first_other != 0) ? 0 : -1, first_other),
                 event_at(comp_ack_of(z, start), (comp_ack_of(z, start) >= 0) ? seen_comp_acks[comp_ack_of(z, start)].at : 0),
                 outcome.name(), cause.name()));

  // The way z took. Every other line is dirty, so its write-back before x came back means that
  // z took its way. A snoop accepted before the fill can keep x's way from the victim choice in
  // two ways: it reads dirty x from S2 on, or it leaves x in S and the store's RD_UNIQUE reserves
  // the S way.
  tally.trials++;
  if (first_other != 0 && (refill < 0 || first_other < seen_fills[refill].at)) begin
    if (snoop_offset >= 0 || !(mode == VictimDirty || (seen_snoops[snoop].state == MesiS && upgrade >= 0 &&
                                                       seen_reqs[upgrade].at < first_other))) begin
      fail($sformatf("%s: setup: z took the way of line 0x%h (written back in cycle %0d), not that of x", what,
                     other_victim, first_other));
    end
    tally.other_way++;
  end else begin
    tally.way_taken++;
  end

  // data that left as x
  carried = 1'b0;
  if (seen_snoops[snoop].data) carried = check_beat(beat_of(x, 1'b1, start), "snoop data", x, base_x, stored_x, z, 1'b0, what);
  if (write_back >= 0) begin
    tally.written_back++;
    if (check_beat(beat_of(x, 1'b0, start), "write-back data", x, base_x, stored_x, z, 1'b0, what)) carried = 1'b1;
  end
  if (carried) tally.carried++;
  if (upgrade >= 0) tally.refetched++;

  // snoop outcome by the interface tables
  if (!tx) begin
    if (ack >= 0 && seen_acks[ack].at < seen_snoops[snoop].at) begin
      tally.after_ack++;
    end else if (!seen_snoops[snoop].data) begin
      fail($sformatf("%s: snoop of dirty x before its WB_ACK answered %s without data", what, seen_snoops[snoop].state.name()));
    end else if (write_back >= 0 && seen_reqs[write_back].at <= seen_snoops[snoop].at) begin
      tally.in_entry++;
    end else begin
      tally.in_line++;
    end
  end else begin
    if (seen_snoops[snoop].data) fail($sformatf("%s: snoop of x, which is never M outside the write set, answered with data", what));
    if (outcome == TxAborted) begin
      if (cause != (req_tx ? CauseConflict : CauseNontxConflict)) begin
        fail($sformatf("%s: the transaction aborted with %s after a snoop with req_tx %0d", what, cause.name(), req_tx));
      end
      if (seen_snoops[snoop].state != MesiI) fail($sformatf("%s: the conflicting snoop answered %s, expected I", what, seen_snoops[snoop].state.name()));
    end else begin
      if (mode == VictimReadSet && inval) fail($sformatf("%s: the transaction committed after SNP_INVAL of a line it read", what));
      if (refill < 0) begin
        fail($sformatf({"%s: the transaction committed, but no fill of x followed the snoop (answered %s), so its",
                        " store was in x when the snoop took it"}, what, seen_snoops[snoop].state.name()));
      end
    end
  end

  // x read by a peer, z by the core
  if (tx && outcome == TxAborted) peer_sees(1, x, base_x, what);
  else peer_holds_stores(1, x, first_store, what);
  core_sees(z, u_home.l2_line(z), what, missed);
endtask

function automatic void report_evict_tally(string name, evict_tally_t tally);
  info($sformatf({"%s: %0d trials; z took the way of x %0d, another way %0d; x written back %0d; snoop found x in",
                  " the line %0d, in its write-back entry %0d, after its WB_ACK %0d; store in data leaving as x %0d,",
                  " fetched again %0d; committed %0d, aborted %0d"}, name, tally.trials, tally.way_taken,
                 tally.other_way, tally.written_back, tally.in_line, tally.in_entry, tally.after_ack, tally.carried,
                 tally.refetched, tally.committed, tally.aborted));
endfunction

task automatic evict_quiet_models();
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  u_core.abort_ready_permille = 1000;
endtask

task automatic test_victim_dirty_store_snoop();
  evict_tally_t tally;
  int store_offsets[$];
  int trial;
  string what;
  evict_quiet_models();
  tally = '{default: 0};
  store_offsets = '{-16, -15, -14, -12, -10, -8, -5, -2};
  trial = 0;
  /*verilator unroll_disable*/
  foreach (store_offsets[s]) begin
    /*verilator unroll_disable*/
    for (int inval = 0; inval < 2; inval++) begin
      /*verilator unroll_disable*/
      for (int offset = -2; offset <= 8; offset++) begin
        what = $sformatf("%s, store %0d, snoop %0d cycles from the fill", either(inval != 0, "SNP_INVAL", "SNP_SHARED"),
                         store_offsets[s], offset);
        victim_snoop_trial(32'(trial % 48), VictimDirty, inval != 0, 1'b0, offset, store_offsets[s], what, tally);
        trial++;
      end
    end
  end
  report_evict_tally("dirty victim", tally);
  if (tally.carried == 0 || tally.refetched == 0) fail("setup: the sweep did not reach both orders of store and eviction");
  if (tally.in_line == 0 || tally.in_entry == 0) fail("setup: the snoops did not find x both in the line and in its write-back entry");
  finish_test();
endtask

task automatic transactional_victim_sweep(evict_mode_e mode, string name);
  evict_tally_t tally;
  int store_offsets[$];
  int trial;
  string what;
  evict_quiet_models();
  tally = '{default: 0};
  store_offsets = '{-14, -12, -10, -8, -5, -2};
  trial = 0;
  /*verilator unroll_disable*/
  foreach (store_offsets[s]) begin
    /*verilator unroll_disable*/
    for (int kind = 0; kind < 4; kind++) begin
      /*verilator unroll_disable*/
      for (int offset = -2; offset <= 8; offset++) begin
        what = $sformatf("%s req_tx %0d, store %0d, snoop %0d cycles from the fill", either(kind % 2 != 0, "SNP_INVAL", "SNP_SHARED"),
                         kind / 2, store_offsets[s], offset);
        victim_snoop_trial(32'(trial % 48), mode, kind % 2 != 0, kind / 2 != 0, offset, store_offsets[s], what, tally);
        trial++;
      end
    end
  end
  report_evict_tally(name, tally);
  if (tally.committed == 0 || tally.aborted == 0) fail("setup: the sweep did not reach both a commit and an abort");
  if (tally.refetched == 0) fail("setup: no store was fetched again after the eviction of its line");
  finish_test();
endtask

task automatic test_victim_tx_store_snoop();
  transactional_victim_sweep(VictimTxStore, "transactional store to a clean victim");
endtask

task automatic test_sig_victim_store_snoop();
  need_sig_build();
  transactional_victim_sweep(VictimReadSet, "transactional store to a read-set victim");
endtask

typedef struct {
  int trials;
  int before_lookup;
  int outstanding;
  int after_ack;
  int held_back;
  int nearest;
  int farthest;
} upgrade_tally_t;

// An S line x, also held by a peer, and seven dirty lines fill the eight ways of a set after a
// reset, and a partial store to x must upgrade it with RD_UNIQUE. With after clear, a snoop of
// x is queued at the home node ahead of the upgrade and accepted offset cycles after the store,
// so it meets the store in the store buffer, in its lookup or with its RD_UNIQUE outstanding, and
// the home node sends the fill once the snoop is answered. With after set, the snoop is
// accepted offset cycles after the upgrade fill, or, where the home node sends nothing for the
// line, in the cycle after the COMP_ACK.
task automatic upgrade_snoop_trial(int unsigned set, bit inval, bit after, int offset, string what,
                                   inout upgrade_tally_t tally);
  line_t x;
  line_t others[$];
  line_data_t base_x;
  line_data_t stored_x;
  longint unsigned start;
  longint unsigned store_at;
  longint unsigned fill_at;
  longint unsigned snoop_at;
  int first_store;
  int snoop;
  int fill;
  int upgrade;
  int ack;
  int slot;
  int waited;
  int distance;

  apply_reset(2);
  wait_block_ready();
  fixed_fill_latency(EvictRefetchLatency);
  x = set_line(set, 0);
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) others.push_back(set_line(set, tag));
  share_line(x, what);
  /*verilator unroll_disable*/
  foreach (others[i]) begin
    u_core.store(dw_at(others[i], 7), random_be());
    u_core.control(CtrlFence);
    wait_idle();
  end
  base_x = golden_line(x);

  start = cycle;
  first_store = u_core.store_log.size();
  evict_beats.delete();
  evict_watch = 1'b1;
  if (!after) begin
    // snoop ahead of the upgrade at the home node, accepted offset cycles after the store
    fixed_fill_latency(2);
    u_home.hold_snoops = 1'b1;
    u_home.probe(x, inval);
    wait_snoop_queued(x, what);
    store_at = cycle + 4;
    snoop_at = store_at + 64'(offset);
    while (cycle < snoop_at) begin
      next_cycle();
      if (cycle + 2 == store_at) u_core.store(dw_at(x, 2), EvictStoreMask);
      if (cycle + 2 == snoop_at) fire_snoops();
    end
    if (u_core.store_log.size() != first_store + 1 || u_core.store_log[first_store].accepted != store_at) begin
      fail($sformatf("%s: setup: the store to x was not accepted in cycle %0d", what, store_at));
    end
  end else begin
    // upgrade held at the home node with the snoop queued behind it
    hold_reads();
    u_core.store(dw_at(x, 2), EvictStoreMask);
    wait_req(x, ReqRdUnique, start, what);
    waited = 0;
    slot = held_read_slot(x);
    while (slot < 0 || u_home.slots[slot].phase.name() != "PhaseGrant") begin
      next_cycle();
      slot = held_read_slot(x);
      if (++waited > 100) fail($sformatf("%s: setup: the upgrade did not reach its grant", what));
    end
    u_home.hold_snoops = 1'b1;
    u_home.probe(x, inval);
    fill_at = cycle + 6;
    snoop_at = fill_at + 64'(longint'(offset));
    while (cycle < fill_at || cycle < snoop_at) begin
      next_cycle();
      if (cycle + 2 == fill_at) begin
        fixed_fill_latency(EvictRefetchLatency);
        release_read(x, what);
      end
      if (cycle + 2 == snoop_at) fire_snoops();
    end
  end
  wait_snoop_answered(x, start, what);
  u_core.control(CtrlFence);
  settle_all();
  evict_watch = 1'b0;

  snoop = snoop_since(x, start);
  upgrade = req_of(x, ReqRdUnique, start);
  fill = fill_of(x, start);
  ack = comp_ack_of(x, start);
  if (upgrade < 0 || count_reqs(x, ReqRdUnique, start) != 1) begin
    fail($sformatf("%s: %0d RD_UNIQUE of x for one store", what, count_reqs(x, ReqRdUnique, start)));
  end
  if (fill < 0 || seen_fills[fill].state != MesiE || seen_fills[fill].error || ack < 0) begin
    fail($sformatf("%s: setup: the RD_UNIQUE of x was not filled E and acknowledged", what));
  end
  info($sformatf("%s: store %0d, RD_UNIQUE %0d, snoop %0d answered %s data %0d in %0d, fill %0d, COMP_ACK %0d", what,
                 u_core.store_log[first_store].accepted, seen_reqs[upgrade].at, seen_snoops[snoop].at,
                 seen_snoops[snoop].state.name(), seen_snoops[snoop].data, seen_snoops[snoop].answered_at,
                 seen_fills[fill].at, seen_comp_acks[ack].at));
  tally.trials++;

  // the upgrade fill takes the way of x, with or without its S copy
  /*verilator unroll_disable*/
  foreach (others[i]) begin
    if (count_reqs(others[i], ReqWrBack, start) != 0) fail($sformatf("%s: the fill of x evicted line 0x%h", what, others[i]));
  end

  stored_x = with_stores(x, base_x, first_store);
  if (!after) begin
    if (seen_snoops[snoop].at != snoop_at) begin
      fail($sformatf("%s: setup: the snoop was accepted %0d cycles after the store, planned %0d", what,
                     longint'(seen_snoops[snoop].at) - longint'(u_core.store_log[first_store].accepted), offset));
    end
    if (seen_snoops[snoop].data || seen_snoops[snoop].state != (inval ? MesiI : MesiS)) begin
      fail($sformatf("%s: snoop of S line x with the store waiting answered %s with data %0d, expected %s without data", what,
                     seen_snoops[snoop].state.name(), seen_snoops[snoop].data, inval ? "I" : "S"));
    end
    if (seen_fills[fill].at <= seen_snoops[snoop].answered_at) fail($sformatf("%s: setup: the fill of x did not follow the snoop", what));
    if (seen_reqs[upgrade].at < seen_snoops[snoop].at) tally.outstanding++;
    else tally.before_lookup++;
    distance = int'(longint'(seen_snoops[snoop].at) - longint'(seen_fills[fill].at));
    if (tally.outstanding + tally.before_lookup == 1 || distance > tally.nearest) tally.nearest = distance;
    if (tally.outstanding + tally.before_lookup == 1 || distance < tally.farthest) tally.farthest = distance;
  end else begin
    if (seen_fills[fill].at != fill_at) fail($sformatf("%s: setup: the fill of x came in cycle %0d, planned for %0d", what, seen_fills[fill].at, fill_at));
    if (seen_snoops[snoop].at != snoop_at) begin
      if (snoop_at > seen_comp_acks[ack].at || seen_snoops[snoop].at != seen_comp_acks[ack].at + 1) begin
        fail($sformatf("%s: setup: the snoop was accepted %0d cycles after the fill, planned %0d, COMP_ACK %0d cycles after it",
                       what, longint'(seen_snoops[snoop].at) - longint'(fill_at), offset,
                       longint'(seen_comp_acks[ack].at) - longint'(fill_at)));
      end
      tally.held_back++;
    end
    if (seen_snoops[snoop].at <= seen_comp_acks[ack].at) fail($sformatf("%s: a snoop of x between its fill and the COMP_ACK", what));
    tally.after_ack++;
    if (!seen_snoops[snoop].data || seen_snoops[snoop].state != (inval ? MesiI : MesiS)) begin
      fail($sformatf("%s: snoop of x after its E fill and COMP_ACK answered %s with data %0d, expected %s with data", what,
                     seen_snoops[snoop].state.name(), seen_snoops[snoop].data, inval ? "I" : "S"));
    end
    void'(check_beat(beat_of(x, 1'b1, start), "snoop data", x, base_x, stored_x, x, 1'b1, what));
  end

  peer_holds_stores(1, x, first_store, what);
endtask

task automatic test_upgrade_fill_snoop();
  upgrade_tally_t tally;
  int trial;
  string what;
  evict_quiet_models();
  tally = '{default: 0};
  trial = 0;
  /*verilator unroll_disable*/
  for (int inval = 0; inval < 2; inval++) begin
    /*verilator unroll_disable*/
    for (int offset = 0; offset <= 20; offset++) begin
      what = $sformatf("%s %0d cycles after the store", either(inval != 0, "SNP_INVAL", "SNP_SHARED"), offset);
      upgrade_snoop_trial(32'(trial % 48), inval != 0, 1'b0, offset, what, tally);
      trial++;
    end
    /*verilator unroll_disable*/
    for (int offset = -2; offset <= 18; offset++) begin
      what = $sformatf("%s %0d cycles from the upgrade fill", either(inval != 0, "SNP_INVAL", "SNP_SHARED"), offset);
      upgrade_snoop_trial(32'(trial % 48), inval != 0, 1'b1, offset, what, tally);
      trial++;
    end
  end
  info($sformatf({"upgrade: %0d trials; snoop before the lookup of the store %0d, with the RD_UNIQUE outstanding %0d,",
                  " %0d to %0d cycles before the fill; after the COMP_ACK %0d, of which %0d held back by the home node",
                  " until the cycle after the COMP_ACK"}, tally.trials, tally.before_lookup, tally.outstanding,
                 -tally.nearest, -tally.farthest, tally.after_ack, tally.held_back));
  if (tally.before_lookup == 0 || tally.outstanding == 0) fail("setup: the snoops did not meet the store both before its lookup and with its RD_UNIQUE outstanding");
  if (tally.after_ack == tally.held_back) fail("setup: no snoop was accepted at its planned offset after the upgrade fill");
  finish_test();
endtask

// victim invalidations in the set under watch and load activity on its first way
typedef struct {
  longint unsigned at;
  int unsigned     way;
} touch_inval_t;

bit              touch_watch = 1'b0;
int unsigned     touch_set = 0;
int unsigned     touch_way = 0;
touch_inval_t    touch_invals[$];
longint unsigned touch_reads[$];
bit              touch_marks[$];
longint unsigned touch_lookups[$];

always @(posedge clk) begin
  if (rst_n && touch_watch) begin
    if (u_dut.victim_inval_valid && 32'(u_dut.victim_inval_set) == touch_set) begin
      touch_invals.push_back('{at: cycle, way: 32'(u_dut.victim_inval_way)});
    end
    if (u_dut.ld_touch_valid && 32'(u_dut.ld_touch_set) == touch_set && 32'(u_dut.ld_touch_way) == touch_way) begin
      touch_reads.push_back(cycle - 1);
      touch_marks.push_back(u_dut.ld_touch_tx);
    end
    if (u_dut.ld_tag_req && u_dut.ld_tag_gnt && 32'(u_dut.ld_tag_set) == touch_set) touch_lookups.push_back(cycle + 1);
  end
end

// where the load's lookup fell against the invalidation of x's way
typedef enum int {
  SlotBefore,
  SlotJudging,
  SlotIn,
  SlotAfter
} touch_slot_e;

typedef struct {
  int trials;
  int replays;
  int hits;
  int misses;
  int before_x;
  int before_other;
  int judging_x;
  int judging_other;
  int in_x;
  int after_x;
  int committed;
  int aborted;
} touch_tally_t;

// how x is held and how the load finds its bytes without a macro read
typedef enum int {
  TouchDirty,
  TouchClean,
  TouchStored
} touch_mode_e;

typedef struct {
  bit          hit;
  bit          committed;
  adl_cause_e  cause;
  touch_slot_e slot;
  bit          victim_x;
  line_t       gone;
  bit          read_set_gone;
  string       trace;
} touch_result_t;

function automatic int first_at(longint unsigned cycles[$], longint unsigned from);
  /*verilator unroll_disable*/
  foreach (cycles[i]) if (cycles[i] >= from) return i;
  return -1;
endfunction

// REQ messages from a cycle on, as offsets from it, so that a run from reset can be compared
function automatic string req_trace(longint unsigned from, longint unsigned upto);
  string text;
  text = "";
  /*verilator unroll_disable*/
  foreach (seen_reqs[i]) begin
    if (seen_reqs[i].at >= from && seen_reqs[i].at <= upto) begin
      text = {text, $sformatf(" %s 0x%h +%0d", seen_reqs[i].op.name(), seen_reqs[i].line, seen_reqs[i].at - from)};
    end
  end
  return text;
endfunction

// x (tag 0) is filled first after a reset, so it takes way (set mod 8). It is M in TouchDirty
// and E otherwise, and a plain load of x leaves its row 2 in the row buffer. A plain load of z
// (tag 8) misses with its fill held, then a transaction reads the seven other lines of the set,
// which are filled with R. x is then the only way with R and W clear, and the fill of z must
// take it. A transactional load of doubleword 5 of x is accepted offset cycles from that fill.
// In TouchStored a transactional store of the whole doubleword is accepted in the cycle before
// it, so the load takes its bytes from the store buffer. With snoop_line set, the run repeats
// one in which a read-set line left, and an SNP_INVAL of that line comes before the commit.
task automatic victim_touch_trial(int unsigned set, touch_mode_e mode, int offset, line_t snoop_line, string what,
                           output touch_result_t result);
  line_t x;
  line_t z;
  line_t others[$];
  line_t order[$];
  line_t gone[$];
  line_data_t base_x;
  logic [ApbDataWidth-1:0] last_line;
  longint unsigned start;
  longint unsigned fill_at;
  longint unsigned race_at;
  longint unsigned settled;
  longint unsigned probe_at;
  longint unsigned read_at;
  longint unsigned lookup_at;
  longint unsigned inval_at;
  int unsigned txn;
  int control;
  int commit;
  int first_load;
  int load;
  int fill;
  int inval;
  int index;
  int write_back;
  int clean_copy;
  int refetch;
  int snoop;
  int waited;
  bit pending;
  bit dirty;
  bit expect_abort;
  int first_store;
  line_data_t expected_x;
  adl_cause_e expected_cause;
  tx_outcome_e outcome;

  x = set_line(set, 0);
  z = set_line(set, 8);
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) others.push_back(set_line(set, tag));
  dirty = mode == TouchDirty;
  result = '{hit: 1'b0, committed: 1'b0, cause: CauseNone, slot: SlotBefore, victim_x: 1'b0, gone: '0,
             read_set_gone: 1'b0, trace: ""};

  apply_reset(2);
  wait_block_ready();
  fixed_fill_latency(20);

  // x first, then its row 2 into the row buffer
  start = cycle;
  if (dirty) begin
    u_core.store(dw_at(x, 1));
    u_core.store(dw_at(x, 5), 8'hf0);
    u_core.control(CtrlFence);
  end else begin
    u_core.load(dw_at(x, 0));
  end
  wait_idle();
  fill = fill_of(x, start);
  if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE) fail($sformatf("%s: setup: x was not granted E", what));
  u_core.load(dw_at(x, 5));
  wait_idle();
  if (fill_of(x, seen_fills[fill].at + 1) >= 0) fail($sformatf("%s: setup: the load that fills the row buffer missed", what));
  base_x = golden_line(x);

  // z held, then the seven others read by the transaction
  start = cycle;
  hold_reads();
  u_core.load(dw_at(z, 3));
  wait_req(z, ReqRdShared, start, what);
  waited = 0;
  while (held_read_slot(z) < 0 || u_home.slots[held_read_slot(z)].phase.name() != "PhaseGrant") begin
    next_cycle();
    if (++waited > 100) fail($sformatf("%s: setup: the read of z did not reach its grant", what));
  end
  fixed_fill_latency(20);
  control = seen_ctrl.size();
  u_core.control(CtrlBegin);
  txn = u_core.program_txn;
  /*verilator unroll_disable*/
  foreach (others[i]) u_core.load(dw_at(others[i], 4));
  waited = 0;
  do begin
    next_cycle();
    pending = u_core.outstanding_count() != 1 || seen_ctrl.size() < control + 1 || !seen_ctrl[control].done;
    /*verilator unroll_disable*/
    foreach (others[i]) if (comp_ack_of(others[i], start) < 0) pending = 1'b1;
    if (++waited > 2000) begin
      u_home.dump();
      u_core.dump();
      fail($sformatf("%s: setup: the seven reads of the transaction did not complete (loads outstanding %0d, BEGIN %s)", what,
                     u_core.outstanding_count(), either(seen_ctrl.size() > control && seen_ctrl[control].done, "answered", "open")));
    end
  end while (pending);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  /*verilator unroll_disable*/
  foreach (others[i]) begin
    fill = fill_of(others[i], start);
    if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE) begin
      fail($sformatf("%s: setup: line 0x%h was not granted E", what, others[i]));
    end
  end
  if (aborts_since(start) != 0) fail($sformatf("%s: the transaction aborted while it read seven lines of an empty set", what));
  idle_cycles(8);

  // fill of z and the load of x at their cycles
  touch_set = set;
  touch_way = set % 8;
  touch_invals.delete();
  touch_reads.delete();
  touch_marks.delete();
  touch_lookups.delete();
  touch_watch = 1'b1;
  first_load = u_core.load_log.size();
  first_store = u_core.store_log.size();
  fill_at = cycle + 64'(EvictLead);
  race_at = fill_at + 64'(longint'(offset));
  while (cycle < fill_at + 4 || cycle < race_at + 4) begin
    next_cycle();
    if (cycle + 2 == fill_at) release_read(z, what);
    if (mode == TouchStored && cycle + 3 == race_at) u_core.store(dw_at(x, 5));
    if (cycle + 2 == race_at) u_core.load(dw_at(x, 5));
  end
  wait_fabric_quiet(what);
  settled = cycle;
  result.trace = req_trace(start, settled);

  // SNP_INVAL of a read-set line that left, ahead of the commit
  probe_at = cycle;
  if (snoop_line != '0) begin
    u_home.probe(snoop_line, 1'b1, 1'b1);
    wait_snoop_answered(snoop_line, probe_at, what);
  end
  commit = seen_ctrl.size();
  u_core.control(CtrlCommit);
  settle_all();
  touch_watch = 1'b0;

  // port events
  fill = fill_of(z, start);
  if (fill < 0 || seen_fills[fill].error || seen_fills[fill].state != MesiE) fail($sformatf("%s: setup: z was not granted E", what));
  if (seen_fills[fill].at != fill_at) fail($sformatf("%s: setup: the fill of z came in cycle %0d, planned for %0d", what, seen_fills[fill].at, fill_at));
  load = latest_load(dw_at(x, 5), first_load);
  if (load < 0) fail($sformatf("%s: the load of x was not answered", what));
  if (u_core.load_log[load].error) fail($sformatf("%s: the load of x was answered with error", what));
  expected_x = with_stores(x, base_x, first_store);
  if (u_core.load_log[load].data != expected_x[64*5+:64]) begin
    fail($sformatf("%s: the load of x returned %h, expected %h", what, u_core.load_log[load].data, expected_x[64*5+:64]));
  end
  if (mode == TouchStored && (u_core.store_log.size() != first_store + 1 || u_core.store_log[first_store].accepted + 1 != u_core.load_log[load].accepted)) begin
    fail($sformatf("%s: setup: the store of x was not accepted in the cycle before the load", what));
  end
  refetch = req_of(x, ReqRdShared, start);
  write_back = req_of(x, ReqWrBack, start);
  clean_copy = req_of(x, ReqWrClean, start);

  // a hit is the load's touch of x's way, reported in the cycle after its read
  index = first_at(touch_reads, u_core.load_log[load].accepted);
  result.hit = index >= 0;
  if (mode != TouchStored && result.hit != (refetch < 0)) begin
    fail($sformatf("%s: the load of x %s a touch of x's way and %s RD_SHARED of x", what, either(result.hit, "made", "made no"),
                   either(refetch < 0, "no", "a")));
  end
  if (!tb_model_pkg::tx_log.exists(txn)) fail($sformatf("%s: transaction %0d not logged", what, txn));
  outcome = tb_model_pkg::tx_log[txn].outcome;
  result.cause = tb_model_pkg::tx_log[txn].cause;
  if (outcome == TxCommitted) result.committed = 1'b1;
  else if (outcome != TxAborted) fail($sformatf("%s: the transaction did not end (%s)", what, outcome.name()));

  // the load's place against the first invalidation of x's way after the fill
  inval = -1;
  /*verilator unroll_disable*/
  foreach (touch_invals[i]) if (inval < 0 && touch_invals[i].way == touch_way && touch_invals[i].at >= fill_at) inval = i;
  inval_at = (inval >= 0) ? touch_invals[inval].at : 0;
  index = -1;
  /*verilator unroll_disable*/
  foreach (touch_invals[i]) if (index < 0 && touch_invals[i].at >= fill_at) index = i;
  result.victim_x = index >= 0 && touch_invals[index].way == touch_way;
  if (result.hit) begin
    read_at = u_core.load_log[load].answered - 2;
    if (touch_reads[index] != read_at || !touch_marks[index]) begin
      fail($sformatf("%s: the hit of x answered in cycle %0d has no transactional touch for its read in cycle %0d", what,
                     u_core.load_log[load].answered, read_at));
    end
    if (inval >= 0 && read_at >= inval_at) begin
      fail($sformatf("%s: the load hit x in cycle %0d, when or after its way was invalidated in cycle %0d", what, read_at, inval_at));
    end
    result.slot = (inval >= 0 && read_at + 1 == inval_at) ? SlotJudging : SlotBefore;
    lookup_at = read_at;
  end else begin
    index = first_at(touch_lookups, u_core.load_log[load].accepted);
    if (index < 0) fail($sformatf("%s: no lookup of the load of x was seen", what));
    lookup_at = touch_lookups[index];
    if (inval < 0 || u_core.load_log[load].answered <= inval_at) begin
      fail($sformatf("%s: the load of x, first looked up in cycle %0d, missed though x's way was not invalidated before its answer", what,
                     lookup_at));
    end

    // a load that loses its way in the judging cycle looks up again in the invalidation cycle
    result.slot = (lookup_at <= inval_at) ? SlotIn : SlotAfter;
  end
  info($sformatf({"%s: fill of z %0d, load of x accepted %0d, looked up %0d, answered %0d, %s; x invalidated %0d,",
                  " first victim %s; WR_BACK x %0d, WR_CLEAN x %0d, RD_SHARED x %0d; transaction %s %s"}, what, fill_at,
                 u_core.load_log[load].accepted, lookup_at, u_core.load_log[load].answered, either(result.hit, "hit", "miss"),
                 event_at(inval, inval_at), either(result.victim_x, "x", "another line"),
                 event_at(write_back, (write_back >= 0) ? seen_reqs[write_back].at : 0),
                 event_at(clean_copy, (clean_copy >= 0) ? seen_reqs[clean_copy].at : 0),
                 event_at(refetch, (refetch >= 0) ? seen_reqs[refetch].at : 0), outcome.name(), result.cause.name()));
  if (result.hit && result.slot == SlotJudging) begin
    $display("%s: R set on x in its judging cycle %0d, x invalidated in cycle %0d", what, read_at, inval_at);
  end

  // write-back kind of dirty x
  if (clean_copy >= 0 && (SigBuild == 0 || !dirty || !result.hit)) begin
    fail($sformatf("%s: WR_CLEAN of x, which is %s", what,
                   (SigBuild == 0) ? "never sent for a victim in adl-base" : "not in the read set"));
  end
  if (dirty && result.victim_x && write_back < 0 && clean_copy < 0) fail($sformatf("%s: dirty x was invalidated without a write-back", what));
  if (dirty && refetch >= 0 && (ack_of(x, start) < 0 || seen_acks[ack_of(x, start)].at > seen_reqs[refetch].at)) begin
    fail($sformatf("%s: RD_SHARED of x in cycle %0d ahead of the WB_ACK of its write-back", what, seen_reqs[refetch].at));
  end

  // the outcome the interface asks for
  expect_abort = 1'b0;
  expected_cause = CauseNone;
  if (snoop_line != '0) begin
    expect_abort = 1'b1;
    expected_cause = CauseConflict;
  end else if (result.hit && (SigBuild == 0 || result.slot == SlotJudging)) begin
    expect_abort = 1'b1;
    expected_cause = CauseCapacity;
  end
  if (SigBuild != 0 && dirty && result.hit && result.slot == SlotBefore && write_back >= 0) begin
    fail($sformatf("%s: x left by WR_BACK in cycle %0d after the transaction read it", what, seen_reqs[write_back].at));
  end
  if (expect_abort) begin
    if (result.committed) fail($sformatf("%s: the transaction committed, expected an abort with %s", what, expected_cause.name()));
    if (result.cause != expected_cause) fail($sformatf("%s: the transaction aborted with %s, expected %s", what, result.cause.name(), expected_cause.name()));
    expect_one_abort(start, expected_cause, what);
  end else begin
    if (!result.committed) fail($sformatf("%s: the transaction aborted with %s, expected a commit", what, result.cause.name()));
    expect_ctrl(commit, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
    if (aborts_since(start) != 0) fail($sformatf("%s: an abort report came, expected none", what));
  end

  // the snooped line answers I without data, and the abort names it
  if (snoop_line != '0) begin
    snoop = snoop_since(snoop_line, probe_at);
    if (seen_snoops[snoop].state != MesiI || seen_snoops[snoop].data) begin
      fail($sformatf("%s: SNP_INVAL of read-set line 0x%h that left answered %s with data %0d, expected I without data", what,
                     snoop_line, seen_snoops[snoop].state.name(), seen_snoops[snoop].data));
    end
    check_abort_bound(snoop, first_abort_since(probe_at), what);
    read_register(RegLastAbortLine, last_line);
    if (last_line != 32'(snoop_line)) fail($sformatf("%s: LAST_ABORT_LINE reads %08h for line 0x%h", what, last_line, snoop_line));
    return;
  end

  // after a commit, the line the fill of z or the refetch of x pushed out
  if (result.committed) begin
    order = '{x};
    /*verilator unroll_disable*/
    foreach (others[i]) order.push_back(others[i]);
    order.push_back(z);
    evicted_after(order, gone);
    if (gone.size() == 0) fail($sformatf("%s: nine lines of one set all hit after the commit", what));
    result.gone = gone[0];
    result.read_set_gone = gone[0] != z;
    if (SigBuild == 0 && result.read_set_gone) fail($sformatf("%s: read-set line 0x%h left the cache and the transaction committed", what, gone[0]));
    info($sformatf("%s: line 0x%h left the set", what, gone[0]));
  end
endtask

// Load acceptance from the fill of z. x is invalidated four cycles after the fill, so the range
// puts the load's lookup from well before its judging cycle to two cycles after its invalidation.
localparam int TouchFirstOffset = -3;
localparam int TouchLastOffset = 6;

task automatic test_victim_load_touch();
  touch_tally_t tally;
  touch_result_t result;
  touch_result_t replay;
  string what;
  int trial;
  evict_quiet_models();
  tally = '{default: 0};
  trial = 0;
  /*verilator unroll_disable*/
  for (int mode = TouchDirty; mode <= TouchStored; mode++) begin
    /*verilator unroll_disable*/
    for (int offset = TouchFirstOffset; offset <= TouchLastOffset; offset++) begin
      what = $sformatf("%s, load %0d cycles from the fill", (mode == TouchDirty) ? "dirty x" : (mode == TouchClean) ? "clean x" :
                       "clean x with a store ahead of the load", offset);
      victim_touch_trial(32'(trial % 48), touch_mode_e'(mode), offset, '0, what, result);
      tally.trials++;
      if (result.hit) tally.hits++;
      else tally.misses++;
      if (result.committed) tally.committed++;
      else tally.aborted++;
      case (result.slot)
        SlotBefore: if (result.victim_x) tally.before_x++; else tally.before_other++;
        SlotJudging: begin
          if (result.victim_x) tally.judging_x++;
          else tally.judging_other++;
        end
        SlotIn: tally.in_x++;
        default: tally.after_x++;
      endcase

      // adl-sig: the same run again with an SNP_INVAL of the read-set line that left
      if (result.committed && result.read_set_gone) begin
        victim_touch_trial(32'(trial % 48), touch_mode_e'(mode), offset, result.gone, {what, ", SNP_INVAL of the line that left"}, replay);
        if (replay.trace != result.trace) begin
          fail($sformatf("%s: setup: the repeated run differs before the snoop:%s against%s", what, replay.trace, result.trace));
        end
        tally.replays++;
      end
      trial++;
    end
  end
  info($sformatf({"load touch against the victim: %0d trials, %0d hits, %0d misses; read before the judging cycle with x",
                  " the victim %0d, with another line %0d; read in the judging cycle of x %0d, of another line %0d;",
                  " looked up in the invalidation of x %0d, after it %0d; committed %0d, aborted %0d; SNP_INVAL of a",
                  " read-set line that left %0d, all aborted"}, tally.trials, tally.hits, tally.misses, tally.before_x,
                 tally.before_other, tally.judging_x, tally.judging_other, tally.in_x, tally.after_x, tally.committed,
                 tally.aborted, tally.replays));
  if (tally.judging_x == 0) fail("setup: no load of x read in the cycle before x was invalidated");
  if (tally.before_x + tally.before_other == 0 || tally.in_x + tally.after_x == 0) begin
    fail("setup: the sweep did not reach loads both before and after the eviction");
  end
  finish_test();
endtask

`ADL_TEST(victim_dirty_store_snoop, test_victim_dirty_store_snoop())
`ADL_TEST(victim_tx_store_snoop, test_victim_tx_store_snoop())
`ADL_TEST(upgrade_fill_snoop, test_upgrade_fill_snoop())
`ADL_TEST(sig_victim_store_snoop, test_sig_victim_store_snoop())
`ADL_TEST(victim_load_touch, test_victim_load_touch())
