// A hit is answered at most five cycles after its first C1 cycle (Microarchitecture, Replay bound).
localparam int unsigned ReplayAfterC1 = 5;

// fixed L2 latency of the tests that time a store against a fill
localparam int unsigned DrainFillLatency = 24;

typedef struct {
  int          loads;
  int          behind;
  int          delayed;
  int unsigned worst;
} replay_tally_t;

// A hit enters C1 in the cycle after its acceptance, or, when it waits in C0 behind a load that
// replays, in the cycle after that load's last C1 cycle, which is two cycles before its response.
// The streams checked here have no miss and no fill, so nothing else holds C0 or the response slot.
function automatic replay_tally_t check_replay_bound(int first, string what);
  replay_tally_t tally;
  longint unsigned entered;
  longint unsigned previous;
  int unsigned after;
  tally = '{loads: 0, behind: 0, delayed: 0, worst: 0};
  previous = 0;
  /*verilator unroll_disable*/
  for (int i = first; i < u_core.load_log.size(); i++) begin
    if (u_core.load_log[i].error) fail($sformatf("%s: a load of the hit stream was answered with error", what));
    entered = u_core.load_log[i].accepted + 1;
    if (previous > entered + 1) begin
      entered = previous - 1;
      tally.behind++;
    end
    after = int'(u_core.load_log[i].answered - entered);
    if (u_core.load_log[i].answered - u_core.load_log[i].accepted > 3) tally.delayed++;
    if (after > tally.worst) tally.worst = after;
    if (after > ReplayAfterC1) begin
      fail($sformatf("%s: load of 0x%h accepted in cycle %0d entered C1 in cycle %0d and was answered %0d cycles later, the replay bound is %0d",
                     what, dw_address(u_core.load_log[i].dw), u_core.load_log[i].accepted, entered, after,
                     ReplayAfterC1));
    end
    tally.loads++;
    previous = u_core.load_log[i].answered;
  end
  return tally;
endfunction

// the bytes of the core's stores to a line from store_log entry first on are in data
function automatic bit holds_stores(line_t line, line_data_t data, int first);
  return with_stores(line, data, first) == data;
endfunction

task automatic peer_holds_stores(int which, line_t line, int first, string what);
  line_data_t copy;
  bit held;
  if (which == 0) u_peer0.load(dw_at(line, 0));
  else u_peer1.load(dw_at(line, 0));
  wait_idle();
  copy = peer_copy(which, line, held);
  if (!held) fail($sformatf("%s: peer %0d holds no copy of line 0x%h after its load", what, which + 1, line));
  same_line(line, copy, with_stores(line, copy, first), $sformatf("%s, copy of peer %0d", what, which + 1));
endtask

task automatic fixed_fill_latency(int unsigned latency);
  u_home.miss_latency_min = latency;
  u_home.miss_latency_max = latency;
endtask

// ways of a set touched so that way leaves last in the pseudo-LRU tree: its pair, then the rest of
// its quarter, then the other half
function automatic int unsigned touch_order(int unsigned way, int unsigned step);
  return way ^ (step + 1);
endfunction

// one load of the line in each other way, in that order, so the line in way is the victim
task automatic make_least_recent(int unsigned set, int unsigned way);
  /*verilator unroll_disable*/
  for (int step = 0; step < 7; step++) begin
    u_core.load(dw_at(set_line(set, (8 + touch_order(way, step) - way) % 8), 6));
    wait_core_idle();
  end
  wait_idle();
endtask

// store and snoop trials

typedef enum int {
  ProbeShared,
  ProbeInval,
  PeerLoad,
  PeerStore
} drain_snoop_e;

typedef struct {
  int trials;
  int carried;
  int refetched;
  int clean_with_data;
  int earliest;
  int latest;
} snoop_tally_t;

function automatic string snoop_kind_name(drain_snoop_e kind);
  case (kind)
    ProbeShared: return "SNP_SHARED probe";
    ProbeInval: return "SNP_INVAL probe";
    PeerLoad: return "peer load";
    default: return "peer store";
  endcase
endfunction

// One store to a line held E or M and one snoop of that line, sent offset cycles after the store
// is accepted or, for a negative offset, before it. The store must leave in the snoop data or be
// fetched again, and a peer must read it afterwards. With busy set, loads of busy_line, another
// line of the same way, run across the store's drain.
task automatic store_snoop_trial(line_t line, int unsigned row, bit full_row, bit dirty, bit fenced,
                                 drain_snoop_e kind, int offset, line_t busy_line, bit busy, string what,
                                 inout snoop_tally_t tally);
  int unsigned other;
  int unsigned uniques;
  int unsigned gap;
  int first_snoop;
  int first_store;
  int snoop;
  int fill;
  int distance;
  longint unsigned start;
  longint unsigned base_stores;
  longint unsigned base_loads;
  bit carried;
  bit refetched;

  // the line in E or M
  other = (2 * row + 3) % 8;
  start = cycle;
  if (dirty) begin
    u_core.store(dw_at(line, other), 8'h01);
    u_core.control(CtrlFence);
  end else begin
    u_core.load(dw_at(line, other));
  end
  wait_idle();
  fill = fill_of(line, start);
  if (fill < 0 || seen_fills[fill].state != MesiE) fail($sformatf("%s: setup: line 0x%h was not granted E", what, line));

  uniques = u_home.unique_reads_of(line);
  first_snoop = u_home.snoop_log.size();
  first_store = u_core.store_log.size();
  base_stores = u_core.stores_accepted;
  base_loads = u_core.loads_accepted;
  gap = (offset < 0) ? -offset - 1 : 0;
  if (busy) begin
    /*verilator unroll_disable*/
    for (int i = 0; i < 48; i++) u_core.load(dw_at(busy_line, (3 * i) % 8));
  end
  u_core.store(dw_at(line, 2 * row), 8'hff, gap, busy ? base_loads + 4 : 0, 0);
  if (full_row) u_core.store(dw_at(line, 2 * row + 1));
  if (fenced) u_core.control(CtrlFence);
  if (offset >= 0) begin
    wait_stores(base_stores + (full_row ? 2 : 1));
    wait_cycles(offset);
  end else if (busy) begin
    wait_accepts(base_loads + 4);
  end
  case (kind)
    ProbeShared: u_home.probe(line, 1'b0);
    ProbeInval: u_home.probe(line, 1'b1);
    PeerLoad: u_peer0.load(dw_at(line, other));
    default: u_peer1.store(dw_at(line, other), 8'hf0);
  endcase
  wait_idle();
  u_core.control(CtrlFence);
  wait_idle();

  // The L2 copy holds the stored bytes only if the snoop data carried them, because a store
  // fetched again stays in the core until a peer reads the line.
  snoop = last_snoop_of(line, first_snoop);
  if (snoop < 0) fail($sformatf("%s: setup: no snoop of line 0x%h reached the core", what, line));
  carried = u_home.snoop_log[snoop].data && holds_stores(line, u_home.l2_line(line), first_store);
  refetched = u_home.unique_reads_of(line) != uniques;
  if (!carried && !refetched) begin
    fail($sformatf({"%s: the store to 0x%h was neither in the snoop data (SNP_RSP %s, data %0d) nor fetched again,",
                    " so it went into a line the core no longer owned or was lost"}, what, dw_address(dw_at(line, 2 * row)),
                   u_home.snoop_log[snoop].state.name(), u_home.snoop_log[snoop].data));
  end
  if (carried) tally.carried++;
  if (refetched) tally.refetched++;
  if (!dirty && u_home.snoop_log[snoop].data) tally.clean_with_data++;
  distance = int'(longint'(u_home.snoop_log[snoop].sent) + 1 - longint'(u_core.store_log[first_store].accepted));
  if (tally.trials == 0 || distance < tally.earliest) tally.earliest = distance;
  if (tally.trials == 0 || distance > tally.latest) tally.latest = distance;
  tally.trials++;
  peer_holds_stores(1, line, first_store, what);
endtask

function automatic void report_snoop_tally(string name, snoop_tally_t tally);
  info($sformatf({"%s: %0d trials, snoop accepted %0d to %0d cycles after the store; store in the snoop data %0d,",
                  " fetched again %0d, clean line answered with data %0d"}, name, tally.trials, tally.earliest,
                 tally.latest, tally.carried, tally.refetched, tally.clean_with_data));
  if (tally.carried == 0 || tally.refetched == 0) begin
    fail($sformatf("%s: setup: the sweep did not reach both orders of snoop and store", name));
  end
endfunction

// victim trials

localparam int VictimPlain = 0;
localparam int VictimQueued = 1;
localparam int FillOtherSet = 2;

typedef struct {
  int trials;
  int evicted;
  int written_back;
  int refetched;
  int near;
  int earliest;
  int latest;
} victim_tally_t;

// After a reset, eight lines of one set take the ways from set mod 8 upward in tag order, the
// victim (tag 0) clean or dirty and the others dirty, and the victim is left least recently
// used. A ninth line of the set then misses, and a store to the victim is accepted about offset
// cycles after its fill. A store that drains before the victim choice leaves with the victim's
// write-back, otherwise it fetches the line again. With FillOtherSet the miss goes to a line of
// another set that takes the same way, so the victim stays. Except in VictimPlain, the store
// is a single doubleword and loads of another line of the way run across its drain.
task automatic victim_trial(int unsigned set, bit dirty, int offset, int mode, string what, inout victim_tally_t tally);
  line_t victim;
  line_t incoming;
  line_t busy_line;
  int unsigned way;
  int unsigned uniques;
  int unsigned others;
  int unsigned lead;
  int first_store;
  int fill;
  int distance;
  longint unsigned start;
  longint unsigned base_loads;
  bit written_back;
  bit refetched;
  bit evicted;
  bit missed;

  apply_reset(2);
  wait_block_ready();
  fixed_fill_latency(DrainFillLatency);
  way = set % 8;
  victim = set_line(set, 0);
  incoming = (mode == FillOtherSet) ? set_line((set + 16) % NumSets, 0) : set_line(set, 8);
  busy_line = set_line((set + 8) % NumSets, 0);

  // one fill at a time, so tag t takes way (set + t) mod 8
  if (dirty) begin
    u_core.store(dw_at(victim, 7), random_be());
    u_core.control(CtrlFence);
  end else begin
    u_core.load(dw_at(victim, 7));
  end
  wait_idle();
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) begin
    u_core.store(dw_at(set_line(set, tag), 7), random_be());
    u_core.control(CtrlFence);
    wait_idle();
  end
  if (mode != VictimPlain) begin
    u_core.load(dw_at(busy_line, 0));
    wait_idle();
  end
  make_least_recent(set, way);

  start = cycle;
  uniques = u_home.unique_reads_of(victim);
  first_store = u_core.store_log.size();
  base_loads = u_core.loads_accepted;
  lead = DrainFillLatency + 32'(offset);
  u_core.load(dw_at(incoming, 3));
  if (mode == VictimPlain) begin
    u_core.store(dw_at(victim, 2), 8'hff, lead, base_loads + 1, 0);
    u_core.store(dw_at(victim, 3));
  end else begin
    u_core.store(dw_at(victim, 2), 8'hff, lead, base_loads + 1, 0);
    /*verilator unroll_disable*/
    for (int i = 0; i < 40; i++) u_core.load(dw_at(busy_line, (3 * i) % 8), 8'hff, (i == 0) ? lead : 0, base_loads + 1, 0);
  end
  wait_idle();
  u_core.control(CtrlFence);
  wait_idle();

  fill = fill_of(incoming, start);
  if (fill < 0) fail($sformatf("%s: setup: no fill of the incoming line", what));
  written_back = count_reqs(victim, ReqWrBack, start) != 0;
  refetched = u_home.unique_reads_of(victim) != uniques;
  others = 0;
  /*verilator unroll_disable*/
  for (int tag = 1; tag < 8; tag++) others += 32'(count_reqs(set_line(set, tag), ReqWrBack, start));

  // Every line but the victim is dirty, so the victim was chosen exactly when none of them was
  // written back, unless the victim came back for the store and took another way.
  evicted = mode != FillOtherSet && (written_back || refetched || others == 0);
  distance = int'(longint'(u_core.store_log[first_store].accepted) - longint'(seen_fills[fill].at));
  if (tally.trials == 0 || distance < tally.earliest) tally.earliest = distance;
  if (tally.trials == 0 || distance > tally.latest) tally.latest = distance;
  tally.trials++;
  if (evicted) begin
    tally.evicted++;
    if (distance >= -8 && distance <= 16) tally.near++;
    if (written_back && holds_stores(victim, u_home.l2_line(victim), first_store)) tally.written_back++;
    else if (refetched) tally.refetched++;
    else begin
      fail($sformatf({"%s: the victim line 0x%h was evicted (write-back %0d) and the store accepted %0d cycles after",
                      " the fill was neither in its write-back data nor fetched again"}, what, victim, written_back,
                     distance));
    end
  end

  // the incoming line holds the L2 data, the victim every store
  core_sees(incoming, u_home.l2_line(incoming), what, missed);
  peer_holds_stores(1, victim, first_store, what);
endtask

function automatic void report_victim_tally(string name, victim_tally_t tally, bit need_eviction);
  info($sformatf({"%s: %0d trials, store accepted %0d to %0d cycles after the fill; victim evicted %0d (%0d near the fill),",
                  " store in the write-back %0d, fetched again %0d"}, name, tally.trials, tally.earliest, tally.latest,
                 tally.evicted, tally.near, tally.written_back, tally.refetched));
  if (need_eviction && (tally.near == 0 || tally.written_back == 0 || tally.refetched == 0)) begin
    fail($sformatf("%s: setup: the sweep did not reach an eviction near the store with the store both before and after it",
                   name));
  end
endfunction

// Design review DR14: a random hit stream of one load and one 8-byte store per cycle
task automatic test_drain_random_pressure();
  line_t lines[$];
  longint unsigned reads;
  longint unsigned stalls;
  longint unsigned base_loads;
  longint unsigned load_start;
  longint unsigned store_start;
  int first;
  int unsigned window;
  replay_tally_t replay;
  u_home.credit_hold_permille = 0;
  apply_reset(4);
  wait_block_ready();
  /*verilator unroll_disable*/
  for (int set = 0; set < 32; set++) begin
    lines.push_back(set_line(set, 0));
    lines.push_back(set_line(set, 1));
  end
  /*verilator unroll_disable*/
  foreach (lines[i]) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(lines[i], dw));
  u_core.control(CtrlFence);
  wait_idle();

  reads = u_home.dut_reads;
  stalls = u_core.store_stall_cycles;
  base_loads = u_core.loads_accepted;
  first = u_core.load_log.size();
  window = 2000;
  /*verilator unroll_disable*/
  for (int i = 0; i < 2600; i++) begin
    u_core.load(dw_at(lines[urange(0, 63)], urange(0, 7)), random_be());
    u_core.store(dw_at(lines[urange(0, 63)], urange(0, 7)));
  end
  wait_accepts(base_loads + 200);
  load_start = u_core.loads_accepted;
  store_start = u_core.stores_accepted;
  wait_cycles(window);
  info($sformatf("random hit stream: %0.3f loads and %0.3f stores per cycle over %0d cycles",
                 real'(u_core.loads_accepted - load_start) / real'(window),
                 real'(u_core.stores_accepted - store_start) / real'(window), window));
  u_core.control(CtrlFence);
  wait_idle();

  if (u_home.dut_reads != reads) fail($sformatf("setup: %0d accesses of the hit stream missed", u_home.dut_reads - reads));
  replay = check_replay_bound(first, "random hit stream");
  info($sformatf("random hit stream: %0d loads, %0d waited in C0 behind a replay, %0d answered later than 3 cycles, worst %0d cycles after the first C1 cycle; %0d cycles with the store buffer full",
                 replay.loads, replay.behind, replay.delayed, replay.worst, u_core.store_stall_cycles - stalls));
  finish_test();
endtask

// Design review DR15: eight lines in one way, stores to their rows in turn and loads of one of them
task automatic test_load_vs_one_way_stores();
  line_t lines[$];
  line_t load_line;
  longint unsigned reads;
  longint unsigned stalls;
  longint unsigned base_stores;
  longint unsigned last_load;
  int first;
  string what;
  replay_tally_t replay;
  u_home.credit_hold_permille = 0;
  apply_reset(4);
  wait_block_ready();

  // sets 8k + 3 put their first line after reset into way 3
  /*verilator unroll_disable*/
  for (int k = 0; k < 8; k++) lines.push_back(way_line(3, k));
  /*verilator unroll_disable*/
  foreach (lines[k]) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(lines[k], dw));
  u_core.control(CtrlFence);
  wait_idle();
  load_line = lines[0];
  reads = u_home.dut_reads;

  // One store a cycle, each to the next of the 28 rows of the other lines. Loads change row each
  // time so the row buffer does not serve them. Even rounds send them back to back.
  /*verilator unroll_disable*/
  for (int round = 0; round < 4; round++) begin
    what = $sformatf("round %0d (%s loads)", round, either(round % 2 == 0, "back-to-back", "spaced"));
    base_stores = u_core.stores_accepted;
    stalls = u_core.store_stall_cycles;
    first = u_core.load_log.size();
    /*verilator unroll_disable*/
    for (int i = 0; i < 900; i++) begin
      u_core.store(dw_at(lines[1 + i % 7], 2 * ((i / 7) % 4) + (i / 28 + round) % 2), (round < 2) ? 8'hff : random_be());
    end
    /*verilator unroll_disable*/
    for (int i = 0; i < 300; i++) begin
      u_core.load(dw_at(load_line, (3 * i + round) % 8), random_be(), (round % 2 == 0) ? 0 : urange(0, 3), 0,
                  base_stores + 16);
    end
    u_core.control(CtrlFence);
    wait_idle();

    replay = check_replay_bound(first, what);
    last_load = u_core.load_log[u_core.load_log.size() - 1].accepted;
    info($sformatf("%s: %0d loads, %0d waited in C0 behind a replay, %0d answered later than 3 cycles, worst %0d cycles after the first C1 cycle; %0d cycles with the store buffer full",
                   what, replay.loads, replay.behind, replay.delayed, replay.worst, u_core.store_stall_cycles - stalls));
    if (u_core.store_stall_cycles == stalls) fail($sformatf("%s: setup: the store buffer never filled", what));
    if (last_load >= u_core.store_log[u_core.store_log.size() - 1].accepted) begin
      fail($sformatf("%s: setup: the loads outlasted the stores, so not every load met them", what));
    end
  end
  if (u_home.dut_reads != reads) fail("setup: an access missed, so a fill may have taken the way");
  finish_test();
endtask

// Design review DR16: the lookup of a plain store in the cycle of a downgrade or an invalidation
// of its line, by a snoop and by a victim choice
task automatic test_drain_lookup_vs_invalidation();
  snoop_tally_t snoops;
  victim_tally_t victims;
  drain_snoop_e kinds[3];
  drain_snoop_e kind;
  line_t line;
  line_t none;
  int trial;
  string what;
  kinds = '{PeerLoad, PeerStore, ProbeInval};
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  u_peer0.snoop_delay_max = 1;
  u_peer1.snoop_delay_max = 1;
  apply_reset(4);
  wait_block_ready();
  snoops = '{default: 0};
  none = '0;
  trial = 0;

  // a single doubleword drains when eight cycles old, or at once behind a fence
  /*verilator unroll_disable*/
  for (int k = 0; k < 3; k++) begin
    kind = kinds[k];
    /*verilator unroll_disable*/
    for (int fenced = 0; fenced < 2; fenced++) begin
      /*verilator unroll_disable*/
      for (int offset = -3; offset < 13; offset++) begin
        line = set_line(16 + trial % 48, 1 + trial / 48);
        what = $sformatf("%s, %s store, snoop offset %0d", snoop_kind_name(kind), either(fenced != 0, "fenced", "lazy"),
                         offset);
        store_snoop_trial(line, urange(0, 3), 1'b0, trial % 3 == 2, fenced != 0, kind, offset, none, 1'b0, what, snoops);
        trial++;
      end
    end
  end
  report_snoop_tally("store against a snoop", snoops);

  victims = '{default: 0};
  /*verilator unroll_disable*/
  for (int dirty = 0; dirty < 2; dirty++) begin
    /*verilator unroll_disable*/
    for (int offset = -6; offset < 14; offset++) begin
      what = $sformatf("%s victim, store offset %0d", either(dirty != 0, "dirty", "clean"), offset);
      victim_trial(32'(offset + 6 + 20 * dirty), dirty != 0, offset, VictimPlain, what, victims);
    end
  end
  report_victim_tally("store against a victim choice", victims, 1'b1);
  finish_test();
endtask

// Design review DR17: a full-row store of an E line against a SNP_INVAL
task automatic test_drain_full_row_vs_inval();
  snoop_tally_t tally;
  line_t line;
  line_t none;
  int trial;
  string what;
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  u_peer1.snoop_delay_max = 1;
  apply_reset(4);
  wait_block_ready();
  tally = '{default: 0};
  none = '0;
  trial = 0;
  /*verilator unroll_disable*/
  for (int by_peer = 0; by_peer < 2; by_peer++) begin
    /*verilator unroll_disable*/
    for (int offset = -7; offset < 12; offset++) begin
      line = set_line(8 + trial % 48, 2 + trial / 48);
      what = $sformatf("%s, snoop offset %0d", either(by_peer != 0, "peer store", "SNP_INVAL probe"), offset);
      store_snoop_trial(line, urange(0, 3), 1'b1, 1'b0, 1'b0, (by_peer != 0) ? PeerStore : ProbeInval, offset, none, 1'b0,
                        what, tally);
      trial++;
    end
  end
  report_snoop_tally("full-row store against SNP_INVAL", tally);
  finish_test();
endtask

// Design review DR18: the older half of a row, just read by a load, held up by a fill on its way
// while the younger half follows
task automatic test_drain_row_buffer_pair();
  line_t line;
  line_t fill_line;
  line_t missing[$];
  line_data_t original;
  int unsigned way;
  int unsigned row;
  int unsigned gaps[4];
  int trial;
  int first_store;
  int fill;
  int near;
  longint unsigned start;
  longint unsigned base_loads;
  longint unsigned older_at;
  longint unsigned younger_at;
  string what;
  bit missed;
  gaps = '{1, 2, 3, 5};
  u_home.credit_hold_permille = 0;
  u_peer1.evict_permille = 0;
  trial = 0;
  near = 0;
  /*verilator unroll_disable*/
  for (int lead = 0; lead < 6; lead++) begin
    /*verilator unroll_disable*/
    for (int g = 0; g < 4; g++) begin
      way = urange(0, 7);
      row = urange(0, 3);
      line = way_line(way, 0);
      fill_line = way_line(way, 1);
      missing = '{set_line((way + 1) % 8, 1), set_line((way + 2) % 8, 1), set_line((way + 3) % 8, 1)};
      what = $sformatf("trial %0d (%s line, load %0d cycles after the miss, younger store %0d cycles after the older)",
                       trial, either(trial % 2 == 0, "M", "E"), DrainFillLatency - 8 + 2 * lead, gaps[g]);
      apply_reset(2);
      wait_block_ready();
      fixed_fill_latency(DrainFillLatency);
      if (trial % 2 == 0) begin
        /*verilator unroll_disable*/
        for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(line, dw));
        u_core.control(CtrlFence);
      end else begin
        u_core.load(dw_at(line, 0));
      end
      wait_idle();
      original = golden_line(line);

      // A miss on way `way` whose fill lands about when the older store drains, a load of the row,
      // three store misses that hold entries so the buffer drains at once, then the two halves.
      start = cycle;
      first_store = u_core.store_log.size();
      base_loads = u_core.loads_accepted;
      u_core.load(dw_at(fill_line, 0));
      u_core.load(dw_at(line, 2 * row + 1), 8'hff, DrainFillLatency - 8 + 2 * lead, base_loads + 1, 0);
      /*verilator unroll_disable*/
      foreach (missing[i]) u_core.store(dw_at(missing[i], 2 * row), 8'hff, 0, base_loads + 2, 0);
      u_core.store(dw_at(line, 2 * row), 8'hff, 0, base_loads + 2, 0);
      u_core.store(dw_at(line, 2 * row + 1), 8'hff, gaps[g], base_loads + 2, 0);
      wait_idle();
      u_core.control(CtrlFence);
      wait_idle();

      fill = fill_of(fill_line, start);
      if (fill < 0) fail($sformatf("%s: setup: no fill of the other line of the way", what));
      older_at = u_core.store_log[first_store + 3].accepted;
      younger_at = u_core.store_log[first_store + 4].accepted;
      if (seen_fills[fill].at + 2 >= older_at && seen_fills[fill].at <= younger_at + 6) near++;
      core_sees(line, with_stores(line, original, first_store), what, missed);
      if (missed) fail($sformatf("%s: the stored line was lost from the cache", what));
      peer_holds_stores(1, line, first_store, what);
      trial++;
    end
  end
  info($sformatf("%0d trials, fill of the way between the older store and a few cycles after the younger in %0d", trial,
                 near));
  if (near == 0) fail("setup: no fill of the way fell between the two stores of the row");
  finish_test();
endtask

// a snoop meeting a single-doubleword store held up by loads on its way
task automatic test_snoop_vs_queued_write();
  snoop_tally_t tally;
  line_t line;
  line_t busy_line;
  int unsigned way;
  int trial;
  string what;
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  u_peer0.snoop_delay_max = 1;
  u_peer1.snoop_delay_max = 1;
  tally = '{default: 0};
  trial = 0;
  /*verilator unroll_disable*/
  for (int kind = 0; kind < 4; kind++) begin
    /*verilator unroll_disable*/
    for (int dirty = 0; dirty < 2; dirty++) begin
      /*verilator unroll_disable*/
      for (int offset = 0; offset < 24; offset += 4) begin
        way = urange(0, 7);
        line = way_line(way, 0);
        busy_line = way_line(way, 1);
        what = $sformatf("%s of %s line, snoop offset %0d", snoop_kind_name(drain_snoop_e'(kind)),
                         either(dirty != 0, "an M", "an E"), offset);
        apply_reset(2);
        wait_block_ready();
        u_core.load(dw_at(busy_line, 0));
        wait_idle();
        store_snoop_trial(line, urange(0, 3), 1'b0, dirty != 0, 1'b0, drain_snoop_e'(kind), offset, busy_line, 1'b1, what,
                          tally);
        trial++;
      end
    end
  end
  report_snoop_tally("snoop against a queued write", tally);
  finish_test();
endtask

// A dirty victim chosen while a store to it waits for its way. The sweep goes cycle by cycle from
// the store issued together with the miss (offset -24), because a store written before the victim
// choice makes its line recently used, and only a write that lands between the choice and the
// eviction leaves with the write-back.
task automatic test_victim_vs_queued_write();
  victim_tally_t tally;
  string what;
  tally = '{default: 0};
  u_home.credit_hold_permille = 0;
  u_peer1.evict_permille = 0;
  /*verilator unroll_disable*/
  for (int offset = -24; offset < 10; offset++) begin
    what = $sformatf("dirty victim, store offset %0d", offset);
    victim_trial(32'(offset + 24) % 48, 1'b1, offset, VictimQueued, what, tally);
  end
  report_victim_tally("victim against a queued write", tally, 1'b1);
  finish_test();
endtask

// A fill into the way of a queued store: into its own line's way after a clean eviction, and into
// the same way of another set.
task automatic test_fill_vs_queued_entry();
  victim_tally_t same_set;
  victim_tally_t other_set;
  string what;
  same_set = '{default: 0};
  other_set = '{default: 0};
  u_home.credit_hold_permille = 0;
  u_peer1.evict_permille = 0;
  /*verilator unroll_disable*/
  for (int offset = -24; offset < 10; offset++) begin
    what = $sformatf("clean victim refilled, store offset %0d", offset);
    victim_trial(32'(offset + 24) % 30, 1'b0, offset, VictimQueued, what, same_set);
    what = $sformatf("fill of another set, store offset %0d", offset);
    victim_trial(32'(offset + 24) % 30 + 32, offset % 4 == 0, offset, FillOtherSet, what, other_set);
  end
  report_victim_tally("fill into the way of an evicted store", same_set, 1'b1);
  report_victim_tally("fill into the same way of another set", other_set, 1'b0);
  finish_test();
endtask

// two entries of one row in flight, the older one draining when the younger is written
task automatic test_drain_same_row_pair();
  line_t line;
  line_t missing[$];
  line_data_t original;
  int unsigned row;
  int unsigned younger_dw;
  int first_store;
  int trial;
  longint unsigned base_loads;
  string what;
  bit missed;
  u_home.credit_hold_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  wait_block_ready();
  fixed_fill_latency(DrainFillLatency);
  trial = 0;
  /*verilator unroll_disable*/
  for (int variant = 0; variant < 4; variant++) begin
    /*verilator unroll_disable*/
    for (int gap = 0; gap < 8; gap++) begin
      line = set_line(16 + trial % 32, 3 + trial / 32);
      row = urange(0, 3);
      what = $sformatf("trial %0d (%s older store, %s line, younger %0d cycles later)", trial,
                       either(variant / 2 == 0, "full-row", "half-row"), either(variant % 2 == 0, "E", "M"), gap);
      if (variant % 2 == 0) u_core.load(dw_at(line, 0));
      else u_core.store(dw_at(line, 0), 8'h80);
      u_core.control(CtrlFence);
      wait_idle();
      original = golden_line(line);

      // A full row drains at once. A half row drains at once behind three store misses to lines
      // of other sets, which hold their entries until their fills.
      first_store = u_core.store_log.size();
      base_loads = u_core.loads_accepted;
      younger_dw = 2 * row + 32'(gap % 2);
      if (variant / 2 == 0) begin
        u_core.store(dw_at(line, 2 * row));
        u_core.store(dw_at(line, 2 * row + 1));
      end else begin
        missing = '{set_line(48 + trial % 16, 40 + 3 * (trial / 16)), set_line(48 + trial % 16, 41 + 3 * (trial / 16)),
                    set_line(48 + trial % 16, 42 + 3 * (trial / 16))};
        /*verilator unroll_disable*/
        foreach (missing[i]) u_core.store(dw_at(missing[i], 1));
        u_core.store(dw_at(line, 2 * row), random_be());
      end
      if (gap % 3 == 1) u_core.load(dw_at(line, 2 * row), 8'hff, gap / 2);
      u_core.store(dw_at(line, younger_dw), random_be(), gap);
      u_core.load(dw_at(line, 2 * row), 8'hff, 0, 0, 0, 1'b1);
      u_core.load(dw_at(line, 2 * row + 1));
      wait_idle();
      u_core.control(CtrlFence);
      wait_idle();
      core_sees(line, with_stores(line, original, first_store), what, missed);
      if (missed) fail($sformatf("%s: the stored line was lost from the cache", what));
      peer_holds_stores(1, line, first_store, what);
      trial++;
    end
  end
  info($sformatf("%0d trials of two stores to one row", trial));
  finish_test();
endtask

// an abort while the store buffer is full of transactional stores, some waiting for fills
task automatic test_tx_abort_full_buffer();
  line_t held[$];
  line_t missing[$];
  line_t lines[$];
  line_data_t old_held[$];
  line_data_t old_values[$];
  longint unsigned start;
  longint unsigned stored;
  longint unsigned stalls;
  longint unsigned base_stores;
  longint unsigned probed;
  longint unsigned full_cycles;
  int control;
  int unsigned tag;
  int snoop;
  string modes[3];
  string what;
  bit missed;
  modes = '{"explicit abort", "irq abort", "conflict abort"};
  tx_start();
  fixed_fill_latency(30);
  tag = 1;
  full_cycles = 0;
  /*verilator unroll_disable*/
  for (int mode = 0; mode < 3; mode++) begin
    /*verilator unroll_disable*/
    for (int delay = 0; delay < 6; delay++) begin
      tag++;
      what = $sformatf("%s %0d cycles after the last store", modes[mode], delay);
      held.delete();
      missing.delete();
      /*verilator unroll_disable*/
      for (int i = 0; i < 4; i++) held.push_back(set_line(24 + i, tag));
      /*verilator unroll_disable*/
      for (int i = 0; i < 6; i++) missing.push_back(set_line(32 + i, tag));
      make_exclusive(held, old_held);
      lines = {held, missing};
      old_values = old_held;
      /*verilator unroll_disable*/
      foreach (missing[i]) old_values.push_back(u_home.l2_line(missing[i]));

      // six store misses hold their entries until their fills, and eight stores to rows of E
      // lines follow, so the buffer is full when the last store is taken
      start = cycle;
      control = seen_ctrl.size();
      stalls = u_core.store_stall_cycles;
      base_stores = u_core.stores_accepted;
      u_core.control(CtrlBegin);
      if (mode == 2) u_core.load(dw_at(held[0], 7));
      /*verilator unroll_disable*/
      foreach (missing[i]) u_core.store(dw_at(missing[i], i % 8));
      /*verilator unroll_disable*/
      foreach (held[i]) begin
        u_core.store(dw_at(held[i], i % 2), random_be());
        u_core.store(dw_at(held[i], 4 + i % 2), random_be());
      end
      while (u_core.stores_accepted < base_stores + 14) next_cycle();
      stored = cycle;
      if (u_core.store_stall_cycles == stalls) fail($sformatf("%s: setup: the store buffer never filled", what));
      full_cycles += u_core.store_stall_cycles - stalls;
      idle_cycles(delay);
      case (mode)
        0: begin
          u_core.control(CtrlAbort, 8'(8'h50 + delay));
          wait_ctrl_done(control + 2, what);
          expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'(8'h50 + delay), what);
        end
        1: begin
          drive_irq(1'b1);
          wait_abort_raised(stored, 40, what);
          drive_irq(1'b0);
        end
        default: begin
          u_home.probe(held[0], 1'b1);
          wait_abort_raised(stored, 40, what);
        end
      endcase
      settle_all();
      if (mode == 1) expect_one_abort(start, CauseInterrupt, what);
      if (mode == 2) expect_one_abort(start, CauseNontxConflict, what);

      // no line keeps a value of the aborted transaction, in the core, the L2 or a peer
      /*verilator unroll_disable*/
      foreach (lines[i]) begin
        probed = cycle;
        u_home.probe(lines[i], 1'b0);
        settle_all();
        snoop = snoop_since(lines[i], probed);
        if (snoop >= 0 && seen_snoops[snoop].data) begin
          fail($sformatf("%s: line 0x%h answered a snoop with data, so the aborted transaction left it M", what, lines[i]));
        end
        core_sees(lines[i], old_values[i], what, missed);
        peer_sees(1, lines[i], old_values[i], what);
      end
    end
  end
  info($sformatf("18 aborts after 14 transactional stores each, %0d cycles with a store waiting for a free entry", full_cycles));
  finish_test();
endtask

// the outermost commit against the last queued writes of its transaction
task automatic test_tx_commit_vs_queued_write();
  line_t lines[$];
  line_t busy_line;
  line_data_t old_values[$];
  line_data_t expected;
  longint unsigned start;
  longint unsigned base_stores;
  int unsigned way;
  int unsigned latency;
  int unsigned slowest;
  int unsigned fastest;
  int control;
  int first;
  string what;
  bit missed;
  slowest = 0;
  fastest = 1000;
  /*verilator unroll_disable*/
  for (int busy = 0; busy < 2; busy++) begin
    /*verilator unroll_disable*/
    for (int delay = 0; delay < 10; delay++) begin
      way = urange(0, 7);
      what = $sformatf("COMMIT %0d cycles after the last store%s", delay, either(busy != 0, ", loads on the way", ""));
      tx_start();
      fixed_fill_latency(DrainFillLatency);
      lines.delete();
      /*verilator unroll_disable*/
      for (int k = 0; k < 4; k++) lines.push_back(way_line(way, k));
      busy_line = way_line(way, 4);
      make_exclusive(lines, old_values);
      u_core.load(dw_at(busy_line, 0));
      settle_all();

      start = cycle;
      control = seen_ctrl.size();
      first = u_core.store_log.size();
      base_stores = u_core.stores_accepted;
      u_core.control(CtrlBegin);
      if (busy != 0) begin
        /*verilator unroll_disable*/
        for (int i = 0; i < 24; i++) u_core.load(dw_at(busy_line, (3 * i) % 8));
      end
      /*verilator unroll_disable*/
      foreach (lines[i]) begin
        u_core.store(dw_at(lines[i], (2 * i + 1) % 8), random_be());
        u_core.store(dw_at(lines[i], (2 * i + 4) % 8));
      end
      while (u_core.stores_accepted < base_stores + 8) next_cycle();
      idle_cycles(delay);
      u_core.control(CtrlCommit);
      wait_ctrl_done(control + 2, what);
      expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
      expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
      latency = int'(seen_ctrl[control+1].answered - seen_ctrl[control+1].accepted);
      if (latency > slowest) slowest = latency;
      if (latency < fastest) fastest = latency;
      settle_all();
      if (aborts_since(start) != 0) fail($sformatf("%s: an abort report followed a commit answered OK", what));

      // each line is a plain M line after the commit, so a snoop takes its data
      /*verilator unroll_disable*/
      foreach (lines[i]) begin
        expected = with_stores(lines[i], old_values[i], first);
        probe_and_expect(lines[i], 1'b0, MesiS, 1'b1, what);
        same_line(lines[i], u_home.l2_line(lines[i]), expected, {what, ", L2 copy after the snoop"});
        core_sees(lines[i], expected, what, missed);
        if (missed) fail($sformatf("%s: a committed line answered S was lost from the cache", what));
      end
    end
  end
  info($sformatf("20 commits, answered %0d to %0d cycles after acceptance", fastest, slowest));
  finish_test();
endtask

// COMP_ACK on RSP out, matched to its line by the MSHR id of the read
typedef struct {
  int unsigned     id;
  line_t           line;
  longint unsigned at;
} seen_comp_ack_t;

seen_comp_ack_t seen_comp_acks[$];

always @(posedge clk) begin
  if (rst_n && rsp_valid && rsp.op == RspCompAck) begin
    seen_comp_acks.push_back('{id: 32'(rsp.id), line: seen_mshr_line.exists(int'(rsp.id)) ? seen_mshr_line[int'(rsp.id)] : '0,
                               at: cycle});
  end
end

function automatic int comp_ack_of(line_t line, longint unsigned from);
  /*verilator unroll_disable*/
  foreach (seen_comp_acks[i]) if (seen_comp_acks[i].line == line && seen_comp_acks[i].at >= from) return i;
  return -1;
endfunction

// The two fills may install one after the other, each with a tag read, four row writes and the
// tag write, which is 16 cycles with the fill-buffer register. Each resting entry takes D0 at
// most once in ten cycles, so the two released full rows pass D0 to D2 within 8 cycles, and
// COMP_ACK leaves from a register. That is 26 cycles, and the bound allows 32.
localparam int unsigned FillToCompAck = 32;

// From a freed MSHR, a resting entry waits at most seven cycles, passes D0 and D1 and its
// RD_UNIQUE leaves through the REQ register, which is 11 cycles, and the bound allows 20.
localparam int unsigned FreeToUpgrade = 20;

// lets a held fill go
function automatic bit release_fill(line_t line);
  bit found;
  found = 1'b0;
  /*verilator unroll_disable*/
  for (int s = 0; s < $size(u_home.slots); s++) begin
    if (u_home.slots[s].valid && u_home.slots[s].agent == AgentDut && u_home.slots[s].line == line) begin
      u_home.slots[s].ready_at = cycle;
      found = 1'b1;
    end
  end
  return found;
endfunction

task automatic wait_comp_ack(line_t line, longint unsigned from, string what, output int index);
  int fill;
  int waited;
  index = -1;
  fill = -1;
  waited = 0;
  while (index < 0) begin
    if (fill < 0) fill = fill_of(line, from);
    index = comp_ack_of(line, from);
    if (index >= 0) break;
    if (fill < 0 && ++waited > 2000) fail($sformatf("%s: no fill of line 0x%h in 2000 cycles", what, line));
    if (fill >= 0 && cycle > seen_fills[fill].at + 64'(FillToCompAck)) begin
      u_home.dump();
      fail($sformatf({"%s: no COMP_ACK for line 0x%h within %0d cycles of its fill in cycle %0d, so the stores",
                      " bound to it did not drain"}, what, line, FillToCompAck, seen_fills[fill].at));
    end
    next_cycle();
  end
  if (fill < 0) fail($sformatf("%s: COMP_ACK for line 0x%h without a fill", what, line));
  if (seen_fills[fill].state != MesiE) fail($sformatf("%s: setup: line 0x%h was granted %s, not E", what, line,
                                                       seen_fills[fill].state.name()));
  if (seen_comp_acks[index].at < seen_fills[fill].at) fail($sformatf("%s: COMP_ACK for line 0x%h before its fill", what, line));
endtask

// Review of the closure work, case 4: every MSHR is busy, both fill buffers hold E fills whose
// COMP_ACK waits for the stores bound to them, and older stores of an S line are turned away by
// the full miss unit on every pass. The turned-away entries must rest so the bound stores drain.
task automatic test_drain_miss_full_rest();
  line_t shared_line;
  line_t queued_line;
  line_t bound_lines[2];
  line_t load_lines[$];
  line_t stored[$];
  line_data_t originals[$];
  line_data_t expected;
  longint unsigned start;
  longint unsigned base_stores;
  longint unsigned first_free;
  longint unsigned upgrade_at;
  longint unsigned queued_at;
  int unsigned base_set;
  int unsigned hold;
  int first_store;
  int acks[2];
  int shared_fill;
  int upgrade_ack;
  int fill;
  int first_load_fill;
  string what;
  bit missed;

  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  wait_block_ready();
  fixed_fill_latency(DrainFillLatency);

  // lines of distinct sets, so every fill takes an invalid way without a victim
  base_set = urange(0, NumSets - 16);
  what = $sformatf("lines from set %0d", base_set);
  shared_line = set_line(base_set, 1);
  bound_lines = '{set_line(base_set + 1, 1), set_line(base_set + 2, 1)};
  queued_line = set_line(base_set + 3, 1);
  /*verilator unroll_disable*/
  for (int i = 0; i < int'(Cfg.MshrEntries) - 3; i++) load_lines.push_back(set_line(base_set + 4 + 32'(i), 1));
  hold = urange(30, 60);
  stored = '{shared_line, bound_lines[0], bound_lines[1]};
  /*verilator unroll_disable*/
  foreach (stored[i]) originals.push_back(golden_line(stored[i]));

  // a peer owns the line that the core will get in S
  u_peer0.load(dw_at(shared_line, 0));
  settle_all();

  // Load misses take all MSHRs but two, and every fill is held. Stores to three rows of the
  // shared line join its RD_SHARED and wait for it. Three entries are used so that turned-away
  // entries alone can keep D0 busy.
  u_home.miss_latency_min = 1_000_000;
  u_home.miss_latency_max = 1_000_000;
  start = cycle;
  u_core.load(dw_at(shared_line, 7));
  /*verilator unroll_disable*/
  foreach (load_lines[i]) u_core.load(dw_at(load_lines[i], 32'(i) % 8));
  wait_req(shared_line, ReqRdShared, start, what);
  /*verilator unroll_disable*/
  foreach (load_lines[i]) wait_req(load_lines[i], ReqRdShared, start, what);
  first_store = u_core.store_log.size();
  base_stores = u_core.stores_accepted;
  /*verilator unroll_disable*/
  for (int row = 0; row < 3; row++) u_core.store(dw_at(shared_line, 2 * 32'(row)), 8'h01 << urange(0, 7));
  wait_stores(base_stores + 3);
  idle_cycles(16);

  // two full rows drain at once, miss and take the last two MSHRs
  /*verilator unroll_disable*/
  foreach (bound_lines[i]) begin
    u_core.store(dw_at(bound_lines[i], 4 * 32'(i)));
    u_core.store(dw_at(bound_lines[i], 4 * 32'(i) + 1));
  end
  wait_req(bound_lines[0], ReqRdUnique, start, what);
  wait_req(bound_lines[1], ReqRdUnique, start, what);

  // a load of one more line waits for an MSHR
  u_core.load(dw_at(queued_line, 3));
  idle_cycles(16);
  if (count_reqs(queued_line, ReqRdShared, start) != 0) fail($sformatf("%s: setup: a ninth line got an MSHR", what));

  // The S grant frees the shared line's MSHR at once, and the waiting load line takes it. The
  // three stores then need an RD_UNIQUE each pass and are turned away.
  if (!release_fill(shared_line)) fail($sformatf("%s: setup: RD_SHARED of the shared line not held", what));
  wait_req(queued_line, ReqRdShared, start, what);
  queued_at = first_req_at(queued_line, ReqRdShared, start);
  shared_fill = fill_of(shared_line, start);
  if (shared_fill < 0 || seen_fills[shared_fill].state != MesiS) begin
    fail($sformatf("%s: setup: the shared line was not granted S", what));
  end
  u_core.load(dw_at(shared_line, 0));
  u_core.load(dw_at(shared_line, 5));
  idle_cycles(hold);
  if (count_reqs(shared_line, ReqRdUnique, start) != 0) begin
    fail($sformatf("%s: setup: the S line sent RD_UNIQUE while every MSHR should have been busy", what));
  end

  // The bound fills go first and take both fill buffers. The load fills follow a cycle later
  // and wait for a fill credit, which comes back only after a COMP_ACK.
  /*verilator unroll_disable*/
  foreach (bound_lines[i]) if (!release_fill(bound_lines[i])) fail($sformatf("%s: setup: RD_UNIQUE not held", what));
  next_cycle();
  /*verilator unroll_disable*/
  foreach (load_lines[i]) if (!release_fill(load_lines[i])) fail($sformatf("%s: setup: RD_SHARED not held", what));
  if (!release_fill(queued_line)) fail($sformatf("%s: setup: RD_SHARED of the waiting line not held", what));
  fixed_fill_latency(DrainFillLatency);

  /*verilator unroll_disable*/
  foreach (bound_lines[i]) wait_comp_ack(bound_lines[i], start, what, acks[i]);
  first_free = seen_comp_acks[acks[0]].at;
  if (seen_comp_acks[acks[1]].at < first_free) first_free = seen_comp_acks[acks[1]].at;

  // the S-line stores take the first free MSHR on their next pass, and the E fill waits for them
  while (first_req_at(shared_line, ReqRdUnique, start) == 0) begin
    if (cycle > first_free + 64'(FreeToUpgrade)) begin
      u_home.dump();
      fail($sformatf("%s: no RD_UNIQUE of the S line within %0d cycles of the first freed MSHR (COMP_ACK in cycle %0d)",
                     what, FreeToUpgrade, first_free));
    end
    next_cycle();
  end
  upgrade_at = first_req_at(shared_line, ReqRdUnique, start);
  wait_comp_ack(shared_line, upgrade_at, what, upgrade_ack);
  settle_all();
  u_core.control(CtrlFence);
  settle_all();

  // both fill buffers held the bound fills until the first COMP_ACK
  first_load_fill = -1;
  /*verilator unroll_disable*/
  foreach (load_lines[i]) begin
    fill = fill_of(load_lines[i], start);
    if (fill < 0) fail($sformatf("%s: no fill for the load of line 0x%h", what, load_lines[i]));
    if (first_load_fill < 0 || seen_fills[fill].at < seen_fills[first_load_fill].at) first_load_fill = fill;
  end
  if (seen_fills[first_load_fill].at <= first_free) begin
    fail($sformatf("%s: setup: a load fill arrived in cycle %0d, before the first COMP_ACK in cycle %0d", what,
                   seen_fills[first_load_fill].at, first_free));
  end

  // loads were checked by the reference model as they were answered, the stored lines are read back
  /*verilator unroll_disable*/
  foreach (stored[i]) begin
    expected = with_stores(stored[i], originals[i], first_store);
    core_sees(stored[i], expected, what, missed);
    if (missed) fail($sformatf("%s: stored line 0x%h was no longer in the cache", what, stored[i]));
    peer_sees(1, stored[i], expected, what);
  end
  info($sformatf({"%s: waiting line took the freed MSHR %0d cycles after the S fill, fills held %0d cycles more;",
                  " COMP_ACK %0d and %0d cycles after the bound fills, first load fill %0d cycles after the first",
                  " COMP_ACK, RD_UNIQUE of the S line %0d cycles after it, its COMP_ACK %0d cycles after its fill"},
                 what, queued_at - seen_fills[shared_fill].at, hold,
                 seen_comp_acks[acks[0]].at - seen_fills[fill_of(bound_lines[0], start)].at,
                 seen_comp_acks[acks[1]].at - seen_fills[fill_of(bound_lines[1], start)].at,
                 seen_fills[first_load_fill].at - first_free, upgrade_at - first_free,
                 seen_comp_acks[upgrade_ack].at - seen_fills[fill_of(shared_line, upgrade_at)].at));
  finish_test();
endtask

`ADL_TEST(drain_random_pressure, test_drain_random_pressure())
`ADL_TEST(load_vs_one_way_stores, test_load_vs_one_way_stores())
`ADL_TEST(drain_lookup_vs_invalidation, test_drain_lookup_vs_invalidation())
`ADL_TEST(drain_full_row_vs_inval, test_drain_full_row_vs_inval())
`ADL_TEST(drain_row_buffer_pair, test_drain_row_buffer_pair())
`ADL_TEST(snoop_vs_queued_write, test_snoop_vs_queued_write())
`ADL_TEST(victim_vs_queued_write, test_victim_vs_queued_write())
`ADL_TEST(fill_vs_queued_entry, test_fill_vs_queued_entry())
`ADL_TEST(drain_same_row_pair, test_drain_same_row_pair())
`ADL_TEST(tx_abort_full_buffer, test_tx_abort_full_buffer())
`ADL_TEST(tx_commit_vs_queued_write, test_tx_commit_vs_queued_write())
`ADL_TEST(drain_miss_full_rest, test_drain_miss_full_rest())
