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

`ADL_TEST(victim_dirty_store_snoop, test_victim_dirty_store_snoop())
`ADL_TEST(victim_tx_store_snoop, test_victim_tx_store_snoop())
`ADL_TEST(upgrade_fill_snoop, test_upgrade_fill_snoop())
`ADL_TEST(sig_victim_store_snoop, test_sig_victim_store_snoop())
