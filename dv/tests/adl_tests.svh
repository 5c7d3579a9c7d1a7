localparam int unsigned BaseLine = 32'h0000_4000;

function automatic line_t set_line(int unsigned set, int unsigned tag);
  int unsigned index;
  index = BaseLine + tag * NumSets + set;
  return line_t'(index);
endfunction

function automatic dw_t dw_at(line_t line, int unsigned index);
  return {line, 3'(index)};
endfunction

function automatic logic [7:0] random_be();
  if (chance(400)) return 8'hff;
  if (chance(300)) return 8'h01 << urange(0, 7);
  return 8'(urange(1, 255));
endfunction

task automatic wait_accepts(longint unsigned loads);
  while (u_core.loads_accepted < loads) @(posedge clk);
endtask

task automatic wait_block_ready();
  while (since_release <= SyncCycles) @(posedge clk);
endtask

task automatic wait_agents();
  do @(posedge clk); while (agents_busy());
endtask

// single loads and stores, hit and miss
task automatic test_smoke();
  line_t a;
  line_t b;
  longint unsigned reads;
  a = set_line(3, 0);
  b = set_line(3, 1);
  apply_reset(4);

  u_core.load(dw_at(a, 0));
  wait_idle();
  reads = u_home.dut_reads;
  u_core.load(dw_at(a, 1));
  u_core.load(dw_at(a, 0), 8'h0f);
  wait_idle();
  if (u_home.dut_reads != reads) fail("a load to a resident line went to the home node");

  // store miss, partial stores, then read back
  u_core.store(dw_at(b, 2));
  u_core.control(CtrlFence);
  wait_idle();
  if (u_home.dut_unique_reads != 1) fail("a store miss did not issue RD_UNIQUE");
  u_core.load(dw_at(b, 2));
  wait_idle();
  u_core.store(dw_at(b, 3), 8'h0f);
  u_core.store(dw_at(b, 3), 8'hf0);
  u_core.store(dw_at(b, 3), 8'h18);
  u_core.load(dw_at(b, 3));
  wait_idle();

  // store and load of one doubleword in the same cycle, store first
  u_core.store(dw_at(a, 4));
  u_core.load(dw_at(a, 4));
  wait_idle();

  // a peer reads the dirty line, another peer takes a line the core holds
  u_peer0.load(dw_at(b, 3));
  wait_idle();
  u_peer1.store(dw_at(a, 4), 8'h0f);
  wait_idle();
  reads = u_home.dut_reads;
  u_core.load(dw_at(a, 4));
  wait_idle();
  if (u_home.dut_reads != reads + 1) fail("a load after a snoop invalidation did not miss");
  finish_test();
endtask

// a load, a store, a fence and an APB access in the first cycle each ready is high
task automatic test_reset_first_access();
  logic [ApbDataWidth-1:0] data;
  bit error;
  fork
    apply_reset(3);
    begin
      wait (!rst_n);
      u_core.load(dw_at(set_line(4, 0), 0));
      u_core.store(dw_at(set_line(4, 1), 0));
    end
  join
  wait_idle();
  if (u_core.first_load_cycle != edge0_cycle + 3 || u_core.first_store_cycle != edge0_cycle + 3) begin
    fail($sformatf("load and store presented through reset were accepted at edge %0d and %0d, expected 3",
                   u_core.first_load_cycle - edge0_cycle, u_core.first_store_cycle - edge0_cycle));
  end

  fork
    apply_reset(2);
    begin
      wait (!rst_n);
      u_core.control(CtrlFence);
    end
  join
  wait_idle();
  if (u_core.first_ctrl_cycle != edge0_cycle + 3) begin
    fail($sformatf("fence presented through reset was accepted at edge %0d", u_core.first_ctrl_cycle - edge0_cycle));
  end

  // setup phase after edge 1, access phase after edge 2
  apply_reset(2);
  @(posedge clk);
  u_apb.read(RegId, data, error);
  if (error || data != IdValue) fail($sformatf("first APB read after reset returned %08h (PSLVERR %0d)", data, error));
  u_core.load(dw_at(set_line(4, 0), 1));
  wait_idle();
  finish_test();
endtask

// credits as early as allowed, with the home node ready before and after the block
task automatic test_link_credit_start();
  u_home.link_delay = 0;
  u_home.credit_hold_permille = 0;
  u_core.load(dw_at(set_line(6, 0), 0));
  apply_reset(3);
  wait_idle();

  u_home.link_delay = 25;
  u_core.load(dw_at(set_line(6, 1), 0));
  u_core.store(dw_at(set_line(6, 2), 1));
  u_core.load(dw_at(set_line(6, 2), 1));
  apply_reset(2);
  wait_idle();
  u_home.link_delay = 0;
  finish_test();
endtask

// a dirty victim whose data waits for a credit, then a load of that line
task automatic test_miss_behind_writeback();
  u_home.credit_hold_permille = 0;
  u_home.hold_dat_wb = 1'b1;
  apply_reset(4);
  for (int tag = 0; tag < 9; tag++) u_core.store(dw_at(set_line(7, tag), 0));
  u_core.control(CtrlFence);
  for (int tag = 0; tag < 9; tag++) u_core.load(dw_at(set_line(7, tag), 0));
  wait_cycles(400);
  if (u_home.dut_write_backs == 0) fail("setup: no dirty eviction took place");
  if (u_core.outstanding_count() == 0) fail("setup: no load waits for the held write-back");
  u_home.hold_dat_wb = 1'b0;
  wait_idle();

  // same with the data sent and the WB_ACK late
  u_home.ack_delay = 200;
  for (int tag = 0; tag < 9; tag++) u_core.store(dw_at(set_line(9, tag), 1));
  u_core.control(CtrlFence);
  for (int tag = 0; tag < 9; tag++) u_core.load(dw_at(set_line(9, tag), 1));
  wait_idle();
  u_home.ack_delay = 0;
  finish_test();
endtask

// eight lines of one set stay resident, so no line of it is held twice
task automatic check_set_resident(int unsigned set, string when);
  longint unsigned reads;
  for (int tag = 1; tag < 8; tag++) u_core.load(dw_at(set_line(set, tag), 0));
  wait_idle();
  reads = u_home.dut_reads;
  for (int tag = 0; tag < 8; tag++) u_core.load(dw_at(set_line(set, tag), 2));
  wait_idle();
  if (u_home.dut_reads != reads) fail($sformatf("eight lines of one set did not stay resident %s", when));
endtask

// a store to an S line, with and without an SNP_INVAL before its fill
task automatic test_store_upgrade_shared();
  line_t x;
  line_t y;
  longint unsigned reads;
  longint unsigned uniques;
  x = set_line(11, 0);
  y = set_line(12, 0);
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  u_peer0.load(dw_at(x, 0));
  wait_idle();
  u_core.load(dw_at(x, 1));
  wait_idle();
  if (u_home.last_fill_state != MesiS) fail("setup: the core did not get the line in S");
  uniques = u_home.dut_unique_reads;
  u_core.store(dw_at(x, 1));
  u_core.load(dw_at(x, 1));
  u_core.control(CtrlFence);
  wait_idle();
  if (u_home.dut_unique_reads != uniques + 1) fail("a store to an S line did not issue RD_UNIQUE");
  check_set_resident(11, "after the upgrade");

  u_peer1.store(dw_at(x, 1));
  wait_idle();
  reads = u_home.dut_reads;
  u_core.load(dw_at(x, 1));
  wait_idle();
  if (u_home.dut_reads != reads + 1) fail("the line was invalidated but a load of it hit");

  // the peer's SNP_INVAL reaches the core while its RD_UNIQUE waits behind the peer
  u_peer0.load(dw_at(y, 0));
  wait_idle();
  u_core.load(dw_at(y, 1));
  wait_idle();
  if (u_home.last_fill_state != MesiS) fail("setup: the core did not get the second line in S");
  u_home.hold_snoops = 1'b1;
  u_peer1.store(dw_at(y, 2));
  wait_cycles(10);
  uniques = u_home.dut_unique_reads;
  u_core.store(dw_at(y, 2));
  u_core.control(CtrlFence);
  wait_cycles(40);
  if (u_home.dut_unique_reads != uniques + 1) fail("setup: the core's RD_UNIQUE was not sent before the snoop");
  u_home.hold_snoops = 1'b0;
  wait_idle();
  u_core.load(dw_at(y, 2));
  wait_idle();
  check_set_resident(12, "after an upgrade that lost its S copy to a snoop");
  finish_test();
endtask

// hit streams: one load and one store presented every cycle for 10,000 cycles
task automatic warm_regions(output line_t region_a[$], output line_t region_b[$]);
  region_a.delete();
  region_b.delete();
  for (int set = 0; set < 32; set++) begin
    region_a.push_back(set_line(set, 0));
    region_b.push_back(set_line(set, 1));
  end
  apply_reset(4);
  wait_block_ready();
  foreach (region_a[i]) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(region_a[i], dw));
  foreach (region_b[i]) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(region_b[i], dw));
  u_core.control(CtrlFence);
  wait_idle();
endtask

task automatic run_stream(string name, line_t loads_from[$], line_t stores_to[$], bit random_order,
                          int unsigned lag);
  int unsigned count;
  int unsigned load_index;
  int unsigned store_index;
  longint unsigned load_start;
  longint unsigned store_start;
  longint unsigned reads;
  logic [ApbDataWidth-1:0] data_start;
  logic [ApbDataWidth-1:0] data_end;
  logic [ApbDataWidth-1:0] tag_start;
  logic [ApbDataWidth-1:0] tag_end;
  real load_rate;
  real store_rate;
  count = 10_000 + 400;
  reads = u_home.dut_reads;
  read_register(RegDataEnables, data_start);
  read_register(RegTagEnables, tag_start);
  for (int unsigned i = 0; i < count; i++) begin
    if (random_order) begin
      load_index = urange(0, loads_from.size() * 8 - 1);
      store_index = urange(0, stores_to.size() * 8 - 1);
    end else begin
      load_index = i % (loads_from.size() * 8);
      store_index = (i + stores_to.size() * 8 - lag) % (stores_to.size() * 8);
    end
    u_core.load(dw_at(loads_from[load_index / 8], load_index % 8));
    u_core.store(dw_at(stores_to[store_index / 8], store_index % 8));
  end
  wait_accepts(u_core.loads_accepted + 100);
  load_start = u_core.loads_accepted;
  store_start = u_core.stores_accepted;
  wait_cycles(10_000);
  load_rate = real'(u_core.loads_accepted - load_start) / 10_000.0;
  store_rate = real'(u_core.stores_accepted - store_start) / 10_000.0;
  u_core.control(CtrlFence);
  wait_idle();
  read_register(RegDataEnables, data_end);
  read_register(RegTagEnables, tag_end);
  if (u_home.dut_reads != reads) fail($sformatf("%0d accesses of the hit stream missed", u_home.dut_reads - reads));
  // every hit stream has the same target, one load and one store per cycle together
  measure($sformatf("hit_%s_loads_per_cycle", name), load_rate, 1.0, 1'b1);
  measure($sformatf("hit_%s_stores_per_cycle", name), store_rate, 1.0, 1'b1);
  info($sformatf("%s stream: data-macro enables per access %0.3f, tag-macro enables per access %0.3f",
                 name, real'(data_end - data_start) / real'(2 * count), real'(tag_end - tag_start) / real'(2 * count)));
endtask

task automatic test_load_hit_latency();
  line_t region_a[$];
  line_t region_b[$];
  int unsigned worst;
  warm_regions(region_a, region_b);
  worst = 0;
  for (int i = 0; i < 16; i++) begin
    u_core.load(dw_at(region_a[urange(0, 31)], urange(0, 7)), random_be());
    wait_idle();
    if (u_core.last_latency > worst) worst = u_core.last_latency;
  end
  measure("load_to_use_cycles", real'(worst), 3.0, 1'b0);
  finish_test();
endtask

task automatic test_inplace_stream();
  line_t region_a[$];
  line_t region_b[$];
  warm_regions(region_a, region_b);
  run_stream("inplace", region_a, region_a, 1'b0, 3);
  finish_test();
endtask

task automatic test_copy_stream();
  line_t region_a[$];
  line_t region_b[$];
  warm_regions(region_a, region_b);
  run_stream("copy", region_a, region_b, 1'b0, 0);
  finish_test();
endtask

task automatic test_random_hit_stream();
  line_t region_a[$];
  line_t region_b[$];
  warm_regions(region_a, region_b);
  run_stream("random", {region_a, region_b}, {region_a, region_b}, 1'b1, 0);
  finish_test();
endtask

// one load a cycle, each to the next line, at a 40-cycle L2
task automatic test_streaming_miss();
  int unsigned count;
  logic [ApbDataWidth-1:0] busy_start;
  logic [ApbDataWidth-1:0] busy_end;
  logic [ApbDataWidth-1:0] cycles_start;
  logic [ApbDataWidth-1:0] cycles_end;
  count = 2400;
  u_home.miss_latency_min = 40;
  u_home.miss_latency_max = 40;
  u_home.credit_hold_permille = 0;
  apply_reset(4);
  for (int unsigned i = 0; i < count; i++) u_core.load(dw_at(set_line(i % NumSets, 16 + i / NumSets), 0));
  wait_block_ready();
  wait_accepts(200);
  u_home.measure = 1'b1;
  read_register(RegMshrBusy, busy_start);
  read_register(RegCycles, cycles_start);
  wait_accepts(64'(count - 200));
  read_register(RegMshrBusy, busy_end);
  read_register(RegCycles, cycles_end);
  u_home.measure = 1'b0;
  wait_idle();
  // an MSHR is busy from allocation to free; the id it holds on the fabric
  // from read request to COMP_ACK is the part of that seen from outside
  measure("mshr_busy_streaming", real'(u_home.measure_held_sum) / real'(u_home.measure_cycles), 7.0,
          1'b1);
  info($sformatf("reads in flight from request to fill: %0.3f on average",
                 real'(u_home.measure_busy_sum) / real'(u_home.measure_cycles)));
  info($sformatf("MSHR_BUSY over CYCLES in the same window: %0.3f", real'(busy_end - busy_start) /
                 real'(cycles_end - cycles_start)));
  finish_test();
endtask

// the home node snoops whenever it may while the core misses and drains
task automatic test_snoop_flood();
  line_t pool[$];
  longint unsigned snoops_before;
  longint unsigned start;
  dw_t dw;
  u_home.credit_hold_permille = 0;
  apply_reset(4);
  for (int set = 20; set < 23; set++) for (int tag = 0; tag < 10; tag++) pool.push_back(set_line(set, tag));
  u_home.probe_pool = pool;
  for (int i = 0; i < 40; i++) u_home.probe_pool.push_back(set_line(40 + i % 8, 30 + i));
  u_home.probe_permille = 1000;
  u_home.probe_inval_permille = 300;
  snoops_before = u_home.dut_snoops;
  start = cycle;
  for (int i = 0; i < 3000; i++) begin
    dw = dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7));
    if (chance(500)) u_core.load(dw, random_be(), urange(0, 2));
    else u_core.store(dw, random_be(), urange(0, 2));
  end
  wait_agents();
  info($sformatf("snoops per cycle during the flood: %0.3f over %0d cycles, slowest SNP_RSP %0d cycles",
                 real'(u_home.dut_snoops - snoops_before) / real'(cycle - start), cycle - start,
                 u_home.max_snoop_latency));
  u_home.probe_permille = 0;
  finish_test();
endtask

// second design review, case 6: errored fills with waiting loads, stores and an S upgrade
task automatic test_fill_error_waiters();
  line_t x;
  line_t y;
  line_t z;
  line_t w;
  longint unsigned reads;
  logic [ApbDataWidth-1:0] value;
  x = set_line(13, 0);
  y = set_line(13, 1);
  z = set_line(14, 0);
  w = set_line(15, 0);
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  wait_block_ready();
  expect_read(RegFillError, 32'h0, "FILL_ERROR after reset");

  u_home.forced_errors.push_back(x);
  u_core.load(dw_at(x, 0));
  wait_idle();
  if (u_core.load_errors != 1) fail("the load on an errored fill was not answered with error");
  if (u_home.error_acks != 1) fail("the errored fill got no COMP_ACK");
  reads = u_home.dut_reads;
  u_core.load(dw_at(x, 0));
  wait_idle();
  if (u_core.load_errors != 1) fail("the retry after a fill error failed too");
  if (u_home.dut_reads != reads + 1) fail("the retry did not miss, so the errored fill installed the line");

  // two loads waiting on one errored fill
  u_home.forced_errors.push_back(z);
  u_core.load(dw_at(z, 0));
  u_core.load(dw_at(z, 5));
  wait_idle();
  if (u_core.load_errors != 3) fail("both loads waiting on an errored fill must see the error");
  u_core.load(dw_at(z, 5));
  wait_idle();

  // a store waiting on an errored RD_UNIQUE is dropped, a later one lands
  u_home.forced_errors.push_back(y);
  u_core.store(dw_at(y, 2));
  u_core.control(CtrlFence);
  u_core.load(dw_at(y, 2));
  wait_idle();
  u_core.store(dw_at(y, 2));
  u_core.load(dw_at(y, 2));
  wait_idle();

  // an errored upgrade of an S line leaves no copy behind
  u_peer0.load(dw_at(w, 0));
  wait_idle();
  u_core.load(dw_at(w, 1));
  wait_idle();
  if (u_home.last_fill_state != MesiS) fail("setup: the core did not get the line in S");
  u_home.forced_errors.push_back(w);
  u_core.store(dw_at(w, 1));
  u_core.control(CtrlFence);
  wait_idle();
  reads = u_home.dut_reads;
  u_core.load(dw_at(w, 1));
  wait_idle();
  if (u_home.dut_reads != reads + 1) fail("the S copy survived an errored upgrade");

  expect_read(RegFillError, 32'h1, "FILL_ERROR after errored fills");
  expect_read(RegFillErrors, ApbDataWidth'(u_home.dut_error_fills), "FILL_ERRORS");
  read_register(RegStoreDrops, value);
  if (value != 2) fail($sformatf("STORE_DROPS reads %0d, expected the 2 stores that waited", value));
  u_apb.write(RegFillError, 32'h1, value[0]);
  expect_read(RegFillError, 32'h0, "FILL_ERROR after write-one-to-clear");
  finish_test();
endtask

// a fence waits for buffered stores, stores on misses and stores dropped by a fill error
task automatic test_fence_order();
  u_home.credit_hold_permille = 200;
  apply_reset(4);
  for (int i = 0; i < 6; i++) u_core.store(dw_at(set_line(24 + i, 0), i), random_be());
  u_core.load(dw_at(set_line(30, 0), 0));
  wait_idle();
  u_core.store(dw_at(set_line(30, 0), 1));
  u_home.forced_errors.push_back(set_line(31, 0));
  u_core.store(dw_at(set_line(31, 0), 1));
  u_core.control(CtrlFence);
  wait_agents();

  // the peers must now see every store that the fence covered
  for (int i = 0; i < 6; i++) u_peer0.load(dw_at(set_line(24 + i, 0), i));
  u_peer1.load(dw_at(set_line(30, 0), 1));
  wait_idle();
  finish_test();
endtask

// COMMIT and ABORT outside a transaction answer ERROR and change nothing
task automatic test_control_error_ops();
  line_t a;
  a = set_line(33, 0);
  apply_reset(4);
  u_core.store(dw_at(a, 0));
  u_core.control(CtrlCommit);
  u_core.control(CtrlAbort, 8'h5a);
  u_core.store(dw_at(a, 1));
  u_core.control(CtrlCommit);
  u_core.control(CtrlAbort);
  u_core.control(CtrlFence);
  wait_idle();
  expect_read(RegStatus, 32'h0, "STATUS after control ops outside a transaction");
  expect_read(RegLastAbort, 32'h0, "LAST_ABORT after control ops outside a transaction");
  for (int cause = 1; cause < NumCauses; cause++) begin
    expect_read(RegAborts + ApbAddrWidth'(4 * (cause - 1)), 32'h0, reg_name(RegAborts + ApbAddrWidth'(4 * (cause - 1))));
  end
  expect_read(RegCommits, 32'h0, "COMMITS after control ops outside a transaction");

  // the stores were plain, so a peer sees them at once, and irq_i outside a transaction has no effect
  u_peer0.load(dw_at(a, 0));
  u_peer0.load(dw_at(a, 1));
  wait_idle();
  u_core.irq_permille = 200;
  for (int i = 0; i < 20; i++) u_core.load(dw_at(a, i % 8), 8'hff, urange(0, 3));
  u_core.control(CtrlCommit);
  wait_idle();
  u_core.irq_permille = 0;
  finish_test();
endtask

// register map, reset values, access types and counters
task automatic test_regs_access();
  logic [ApbDataWidth-1:0] build;
  logic [ApbDataWidth-1:0] value;
  logic [ApbDataWidth-1:0] first;
  logic [ApbDataWidth-1:0] second;
  longint unsigned loads;
  longint unsigned stores;
  bit error;
  apply_reset(4);
  wait_block_ready();
  build = ApbDataWidth'(Cfg.SigEnable) | (32'($clog2(Cfg.Ways)) << 4) | (32'($clog2(Cfg.Sets)) << 8) |
          (32'($clog2(Cfg.LineBytes)) << 12) | (32'(Cfg.MshrEntries) << 16) | (32'(Cfg.MaxNesting) << 20);
  expect_read(RegId, IdValue, "ID");
  expect_read(RegBuild, build, "BUILD");
  expect_read(RegStatus, 32'h0, "STATUS");
  expect_read(RegControl, 32'h0, "CONTROL");
  expect_read(RegFillError, 32'h0, "FILL_ERROR");
  for (int offset = 'h14; offset <= 'h38; offset += 4) begin
    expect_read(ApbAddrWidth'(offset), 32'h0, $sformatf("register 0x%03h", offset));
  end
  expect_read(RegLoads, 32'h0, "LOADS");
  expect_read(RegStores, 32'h0, "STORES");
  expect_read(RegGatedCycles, 32'h0, "GATED_CYCLES");
  expect_read(RegStoreDrops, 32'h0, "STORE_DROPS");
  expect_read(RegFillErrors, 32'h0, "FILL_ERRORS");
  expect_read(RegMshrBusy, 32'h0, "MSHR_BUSY");
  read_register(RegCycles, first);
  read_register(RegCycles, second);
  if (second - first != 3) fail($sformatf("CYCLES advanced by %0d over one APB access of 3 cycles", second - first));

  // errors: unmapped, misaligned, read-only
  expect_error(1'b0, RegLastMapped + 4);
  expect_error(1'b0, 12'hffc);
  expect_error(1'b1, 12'hffc);
  expect_error(1'b0, 12'h002);
  expect_error(1'b1, RegId);
  expect_error(1'b1, RegLoads);
  expect_read(RegId, IdValue, "ID after a write");

  // counters count accepted loads and stores and clear on CONTROL
  loads = u_core.loads_accepted;
  stores = u_core.stores_accepted;
  for (int i = 0; i < 7; i++) u_core.load(dw_at(set_line(35, 0), i));
  for (int i = 0; i < 5; i++) u_core.store(dw_at(set_line(35, 1), i));
  u_core.control(CtrlFence);
  wait_idle();
  expect_read(RegLoads, ApbDataWidth'(u_core.loads_accepted - loads), "LOADS");
  expect_read(RegStores, ApbDataWidth'(u_core.stores_accepted - stores), "STORES");
  read_register(RegDataEnables, value);
  if (value == 0) fail("DATA_ENABLES did not count the accesses");
  read_register(RegTagEnables, value);
  if (value == 0) fail("TAG_ENABLES did not count the accesses");
  read_register(RegMshrBusy, value);
  if (value == 0) fail("MSHR_BUSY did not count the miss");
  u_apb.write(RegControl, 32'h1, error);
  if (error) fail("write of CONTROL raised PSLVERR");
  read_register(RegCycles, value);
  if (value < 1 || value > 4) fail($sformatf("CYCLES reads %0d one access after a clear", value));
  expect_read(RegControl, 32'h0, "CONTROL after a clear");
  expect_read(RegLoads, 32'h0, "LOADS after a clear");
  expect_read(RegStores, 32'h0, "STORES after a clear");
  expect_read(RegMshrBusy, 32'h0, "MSHR_BUSY after a clear");

  // FILL_ERROR is write-one-to-clear, FILL_ERRORS counts
  u_home.forced_errors.push_back(set_line(36, 0));
  u_core.load(dw_at(set_line(36, 0), 0));
  wait_idle();
  expect_read(RegFillError, 32'h1, "FILL_ERROR");
  expect_read(RegFillErrors, 32'h1, "FILL_ERRORS");
  u_apb.write(RegFillError, 32'h0, error);
  expect_read(RegFillError, 32'h1, "FILL_ERROR after writing 0");
  u_apb.write(RegFillError, 32'h1, error);
  expect_read(RegFillError, 32'h0, "FILL_ERROR after writing 1");
  expect_read(RegFillErrors, 32'h1, "FILL_ERRORS after clearing the flag");
  finish_test();
endtask

// Random plain traffic with peers, backpressure, fill errors, irq and optional resets. The only
// control op is CtrlFence, so the traffic stays plain once transactions are built.
function automatic void random_core_op(line_t pool[$], int unsigned fence_permille);
  dw_t dw;
  int unsigned pick;
  dw = dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7));
  pick = urange(0, 999);
  if (pick < fence_permille) u_core.control(CtrlFence);
  else if (pick < fence_permille + (1000 - fence_permille) / 2) u_core.load(dw, random_be(), chance(500) ? 0 : urange(0, 3));
  else u_core.store(dw, random_be(), chance(500) ? 0 : urange(0, 3));
endfunction

task automatic restart_peers(line_t pool[$], int unsigned permille);
  u_peer0.pool = pool;
  u_peer1.pool = pool;
  u_peer0.op_permille = permille;
  u_peer1.op_permille = permille;
endtask

// The knobs are drawn from the seed, so the fixed seeds cover small and large pools, tight and
// loose credits and fill-error rates. Plusargs override them.
task automatic test_random(bit with_resets);
  line_t pool[$];
  int unsigned cycles;
  int unsigned sets;
  int unsigned tags;
  int unsigned peer_permille;
  int unsigned fence_permille;
  int unsigned resets;
  longint unsigned start;
  longint unsigned next_reset;
  cycles = 100_000;
  void'($value$plusargs("cycles=%d", cycles));
  // a few contended sets, or now and then a wide pool that keeps the MSHRs and the victims busy
  if (chance(200)) begin
    sets = urange(24, 64);
    tags = urange(10, 16);
  end else begin
    sets = urange(1, 6);
    tags = urange(6, 16);
  end
  for (int set = 0; set < int'(sets); set++) begin
    for (int tag = 0; tag < int'(tags); tag++) pool.push_back(set_line((17 * set + 1) % NumSets, tag));
  end
  for (int i = 0; i < 6; i++) pool.push_back(set_line(50 + i, 20));
  fence_permille = urange(5, 60);
  peer_permille = chance(300) ? 0 : urange(20, 120);
  u_home.credit_hold_permille = chance(300) ? 0 : urange(100, 700);
  u_home.fill_error_permille = chance(300) ? 0 : urange(2, 40);
  u_home.miss_latency_min = urange(2, 30);
  u_home.miss_latency_max = u_home.miss_latency_min + urange(0, 80);
  u_home.ack_delay = chance(200) ? urange(1, 100) : 0;
  u_core.irq_permille = 5;
  void'($value$plusargs("credit_hold=%d", u_home.credit_hold_permille));
  void'($value$plusargs("fill_error=%d", u_home.fill_error_permille));
  void'($value$plusargs("peer_ops=%d", peer_permille));
  info($sformatf("random: %0d cycles, %0d lines, fences %0d/1000, peers %0d/1000, credit hold %0d/1000, fill errors %0d/1000, miss latency %0d to %0d, WB_ACK delay %0d",
                 cycles, pool.size(), fence_permille, peer_permille, u_home.credit_hold_permille,
                 u_home.fill_error_permille, u_home.miss_latency_min, u_home.miss_latency_max, u_home.ack_delay));
  apply_reset(4);
  restart_peers(pool, peer_permille);

  // a reset every 2,000 to 20,000 cycles, with requests queued so one is presented at the first ready edge
  start = cycle;
  next_reset = with_resets ? start + 64'(urange(2000, 20000)) : '1;
  resets = 0;
  while (cycle - start < 64'(cycles)) begin
    while (u_core.load_queue.size() + u_core.store_queue.size() + u_core.ctrl_queue.size() < 48) begin
      random_core_op(pool, fence_permille);
    end
    @(posedge clk);
    if (cycle >= next_reset) begin
      apply_reset(urange(1, 4));
      restart_peers(pool, peer_permille);
      resets++;
      next_reset = cycle + 64'(urange(2000, 20000));
    end
  end
  info($sformatf("random: %0d resets, %0d loads and %0d stores accepted", resets, u_core.loads_accepted,
                 u_core.stores_accepted));
  wait_idle();
  finish_test();
endtask

task automatic wait_stores(longint unsigned stores);
  while (u_core.stores_accepted < stores) @(posedge clk);
endtask

task automatic wait_core_idle();
  do @(posedge clk); while (!u_core.idle());
endtask

function automatic int last_snoop_of(line_t line, int from);
  for (int i = u_home.snoop_log.size() - 1; i >= from; i--) if (u_home.snoop_log[i].line == line) return i;
  return -1;
endfunction

function automatic int last_load_of(dw_t dw);
  for (int i = u_core.load_log.size() - 1; i >= 0; i--) if (u_core.load_log[i].dw == dw) return i;
  return -1;
endfunction

function automatic int pending_bytes(dw_t dw, logic [7:0] be);
  int count;
  count = 0;
  for (int lane = 0; lane < DwBytes; lane++) begin
    if (be[lane]) count += tb_model_pkg::pending_count(dw_address(dw) + addr_t'(lane));
  end
  return count;
endfunction

// sets 8k + way take that way for their first line after reset
function automatic line_t way_line(int unsigned way, int unsigned index, int unsigned tag = 0);
  return set_line(way + 8 * index, tag);
endfunction

// second design review, case 4: a load that loses its way must not return a younger store
task automatic test_load_replay_younger_store();
  line_t lines[$];
  line_t x;
  dw_t target;
  longint unsigned base_loads;
  longint unsigned base_stores;
  int unsigned fillers;
  int unsigned together;
  int load_index;
  int first_load;
  int younger;
  int delayed;
  int reached;
  longint unsigned stalls;
  logic [7:0] younger_be[4];
  younger_be = '{8'h0f, 8'hf0, 8'hff, 8'h3c};
  apply_reset(4);
  for (int k = 0; k < 8; k++) lines.push_back(way_line(0, k));
  foreach (lines[k]) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(lines[k], dw));
  u_core.control(CtrlFence);
  wait_idle();
  x = lines[0];
  delayed = 0;
  reached = 0;
  stalls = u_core.store_stall_cycles;
  for (int trial = 0; trial < 96; trial++) begin
    fillers = 6 + 2 * (trial % 3);
    together = (trial / 2) % 3;
    target = dw_at(x, (trial / 6) % 8);
    base_loads = u_core.loads_accepted;
    base_stores = u_core.stores_accepted;
    first_load = u_core.load_log.size();

    // Six to ten single-byte stores to rows of other lines of way 0 keep six or more entries
    // occupied, so the drains are urgent.
    for (int f = 0; f < int'(fillers); f++) begin
      u_core.store(dw_at(lines[1 + f % 7], 2 * ((trial + f / 7) % 4)), 8'h01 << (f % 8));
    end
    u_core.store(target, 8'h0f);

    // the load goes with the older store or one or two cycles after it, the younger store after the load
    u_core.load(target, 8'hff, (together == 2) ? 1 : 0, base_loads, base_stores + 64'(fillers) + ((together == 0) ? 0 : 1));
    u_core.store(target, younger_be[trial % 4], (trial / 4) % 3, base_loads + 1, 0);
    u_core.control(CtrlFence);
    wait_idle();

    load_index = last_load_of(target);
    younger = u_core.store_log.size() - 1;
    if (load_index < first_load) fail("setup: the load of the trial was not logged");
    if (u_core.load_log[load_index].answered - u_core.load_log[load_index].accepted > 3) begin
      delayed++;
      if (u_core.store_log[younger].accepted < u_core.load_log[load_index].answered) reached++;
    end
  end
  info($sformatf("loads delayed inside the block %0d of 96, with the younger store accepted before the answer %0d",
                 delayed, reached));
  info($sformatf("cycles with a store waiting for a free entry: %0d", u_core.store_stall_cycles - stalls));
  if (reached == 0) fail("scenario not reached: no delayed load saw a younger store to its row accepted before its answer");
  finish_test();
endtask

// Loads on one way while six or more store-buffer entries drain into it, so the drains are
// urgent by occupancy. The replay bound puts the response at most five cycles after the first C1
// cycle, which is seen at the port only for a load that enters C1 straight after acceptance: no
// fill holds copy 0 here, and the load before it has left C1 (it is answered two cycles after its
// last C1 cycle). Such a load is answered at most six cycles after acceptance. Loads that follow
// each other more closely can wait in C0 behind a replay and are only checked for their data.
localparam int unsigned LoadReplayBound = 6;

task automatic test_load_vs_pressure_drain();
  line_t lines[$];
  line_t load_line;
  longint unsigned base_stores;
  longint unsigned stalls;
  longint unsigned reads;
  longint unsigned previous_answer;
  int first_load;
  int unsigned latency;
  int unsigned worst;
  int unsigned worst_close;
  int checked;
  int delayed;
  int close;
  int gap;
  u_home.credit_hold_permille = 0;
  apply_reset(4);
  for (int k = 0; k < 8; k++) lines.push_back(way_line(0, k));
  foreach (lines[k]) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(lines[k], dw));
  u_core.control(CtrlFence);
  wait_idle();
  load_line = lines[0];
  stalls = u_core.store_stall_cycles;
  first_load = u_core.load_log.size();
  reads = u_home.dut_reads;

  // One single-byte store a cycle, each to another of the 28 rows of the other lines of way 0,
  // keeps the buffer at six to eight entries. The loads change row each time, so the row buffer
  // does not serve them, and start once the buffer has filled. Even rounds space the loads so
  // that each enters C1 alone, odd rounds send them back to back.
  for (int round = 0; round < 8; round++) begin
    base_stores = u_core.stores_accepted;
    for (int i = 0; i < 1500; i++) begin
      u_core.store(dw_at(lines[1 + i % 7], 2 * ((i / 7) % 4) + (i / 28) % 2), 8'h01 << ((i + round) % 8));
    end
    for (int i = 0; i < 200; i++) begin
      gap = (round % 2 == 0) ? urange(4, 9) : urange(0, 2);
      u_core.load(dw_at(load_line, 2 * ((i + round) % 4) + round % 4 / 2), random_be(), gap, 0, base_stores + 24);
    end
    u_core.control(CtrlFence);
    wait_idle();
  end

  // the load log is in answer order, which for hits is acceptance order
  worst = 0;
  worst_close = 0;
  checked = 0;
  delayed = 0;
  close = 0;
  previous_answer = 0;
  for (int i = first_load; i < u_core.load_log.size(); i++) begin
    latency = int'(u_core.load_log[i].answered - u_core.load_log[i].accepted);
    if (u_core.load_log[i].accepted + 2 >= previous_answer) begin
      checked++;
      if (latency > 3) delayed++;
      if (latency > worst) worst = latency;
      if (latency > LoadReplayBound) begin
        fail($sformatf("a load hit at 0x%h under urgent drains to its way was answered %0d cycles after acceptance, the replay bound allows %0d",
                       dw_address(u_core.load_log[i].dw), latency, LoadReplayBound));
      end
    end else begin
      close++;
      if (latency > worst_close) worst_close = latency;
    end
    previous_answer = u_core.load_log[i].answered;
  end
  info($sformatf("%0d loads entering C1 alone under urgent drains: %0d delayed, slowest %0d cycles; %0d loads close behind another, slowest %0d cycles; %0d cycles with the store buffer full",
                 checked, delayed, worst, close, worst_close, u_core.store_stall_cycles - stalls));
  if (u_home.dut_reads != reads) fail("setup: an access missed, so a fill may have taken the way");
  if (u_core.store_stall_cycles == stalls || delayed < 100) fail("setup: the drains delayed fewer than 100 of the checked loads");
  finish_test();
endtask

// Misses with the fills held back fill the 32-entry load-wait pool, whatever the lines: the next
// load is then held at the port until a fill frees entries. A missed load needs no free MSHR and
// waits in the pool for one, so lines beyond the eighth do not hold the port. Only the lines of
// the first 32 loads can have reads out, at most eight of them. The patterns are 12 lines with
// four loads each interleaved, 40 lines with one load each, and 5 lines with eight loads each in
// turn, where the pool is full after four lines.
// Missed loads wait in the pool, and the lines without an MSHR wait in a queue of
// MissLineQueue lines. The port may hold a load before the pool is full only while
// that queue is full as well.
localparam int unsigned MissLineQueue = 4;

task automatic fill_wait_pool(int unsigned lines, int unsigned per_line, bit grouped, int unsigned tag, string what,
                              inout string failures);
  int unsigned peak;
  int unsigned held;
  int unsigned held_early;
  int unsigned held_wrong;
  int unsigned line;
  int unsigned index;
  int unsigned first_lines;
  int unsigned accepted;
  int unsigned lines_upto[$];
  int first_load;
  int answered;
  int errors;
  bit seen[int unsigned];
  bit seen_all[int unsigned];
  longint unsigned reads;
  longint unsigned fills;
  longint unsigned accepted_before;
  longint unsigned expected_reads;
  reads = u_home.dut_reads;
  fills = u_home.dut_fills;
  accepted_before = u_core.loads_accepted;
  first_load = u_core.load_log.size();
  lines_upto.push_back(0);
  for (int unsigned i = 0; i < lines * per_line; i++) begin
    line = grouped ? i / per_line : i % lines;
    index = grouped ? i % per_line : i / lines;
    if (i < Cfg.LoadWaitEntries) seen[line] = 1'b1;
    seen_all[line] = 1'b1;
    lines_upto.push_back(seen_all.num());
    u_core.load(dw_at(set_line(2 + line, tag), index), random_be());
  end
  first_lines = seen.num();
  peak = 0;
  held = 0;
  held_early = 0;
  held_wrong = 0;
  for (int c = 0; c < 400; c++) begin
    @(posedge clk);
    if (u_core.outstanding_count() > peak) peak = u_core.outstanding_count();
    if (u_core.load_presented && !ld_req_ready) begin
      accepted = int'(u_core.loads_accepted - accepted_before);
      if (u_core.outstanding_count() == Cfg.LoadWaitEntries) held++;
      else begin
        held_early++;
        if (lines_upto[accepted] < Cfg.MshrEntries + MissLineQueue) held_wrong++;
      end
    end
  end
  expected_reads = 64'((first_lines < Cfg.MshrEntries) ? first_lines : Cfg.MshrEntries);
  info($sformatf("%s: %0d missed loads outstanding at most, the next load held %0d cycles with the pool full and %0d cycles before (%0d of them with fewer than %0d missed lines), %0d reads sent",
                 what, peak, held, held_early, held_wrong, Cfg.MshrEntries + MissLineQueue, u_home.dut_reads - reads));
  if (u_home.dut_fills != fills) fail($sformatf("%s: setup: a fill arrived before the pool was checked", what));
  if (peak > Cfg.LoadWaitEntries) begin
    failures = {failures, $sformatf("; %s: %0d missed loads accepted, the pool holds %0d", what, peak, Cfg.LoadWaitEntries)};
  end else if (held_wrong != 0) begin
    failures = {failures, $sformatf("; %s: the port held loads for %0d cycles with room in the pool and fewer than %0d missed lines",
                                    what, held_wrong, Cfg.MshrEntries + MissLineQueue)};
  end else if (peak == Cfg.LoadWaitEntries && held < 300) begin
    failures = {failures, $sformatf("; %s: the load after a full pool was held for only %0d cycles", what, held)};
  end
  if (first_lines < Cfg.MshrEntries + MissLineQueue && peak < Cfg.LoadWaitEntries) begin
    failures = {failures, $sformatf("; %s: the first %0d loads cover %0d lines, but only %0d missed loads were accepted",
                                    what, Cfg.LoadWaitEntries, first_lines, peak)};
  end
  if (u_home.dut_reads - reads != expected_reads) begin
    failures = {failures, $sformatf("; %s: %0d reads sent, expected %0d for the %0d lines of the first %0d loads",
                                    what, u_home.dut_reads - reads, expected_reads, first_lines, Cfg.LoadWaitEntries)};
  end
  wait_idle();
  if (u_home.dut_reads - reads != 64'(lines)) fail($sformatf("%s: %0d reads for %0d missed lines", what,
                                                              u_home.dut_reads - reads, lines));

  // the data of each answer is checked by the model as it arrives
  answered = u_core.load_log.size() - first_load;
  errors = 0;
  for (int i = first_load; i < u_core.load_log.size(); i++) if (u_core.load_log[i].error) errors++;
  if (answered != int'(lines * per_line) || errors != 0) begin
    fail($sformatf("%s: %0d of %0d loads answered, %0d with error", what, answered, lines * per_line, errors));
  end
endtask

task automatic test_wait_pool_full();
  string failures;
  failures = "";
  u_home.credit_hold_permille = 0;
  u_home.miss_latency_min = 500;
  u_home.miss_latency_max = 500;
  apply_reset(4);
  wait_block_ready();
  fill_wait_pool(12, 4, 1'b0, 5, "12 lines, loads interleaved", failures);
  fill_wait_pool(40, 1, 1'b0, 6, "40 lines, one load each", failures);
  fill_wait_pool(5, 8, 1'b1, 7, "5 lines, eight loads each in turn", failures);
  if (failures != "") fail(failures.substr(2, failures.len() - 1));
  finish_test();
endtask

// hits are answered in three cycles while misses wait for their fills, out of order by id
task automatic test_hit_under_miss();
  line_t hits[$];
  line_t misses[$];
  int first_miss;
  longint unsigned reads;
  longint unsigned first_miss_answer;
  longint unsigned last_hit_answer;
  int hit_count;
  int overtaken;
  bit is_hit;
  u_home.credit_hold_permille = 0;
  apply_reset(4);
  for (int i = 0; i < 8; i++) hits.push_back(set_line(2 + i, 0));
  foreach (hits[i]) u_core.load(dw_at(hits[i], 0));
  wait_idle();

  u_home.miss_latency_min = 150;
  u_home.miss_latency_max = 150;
  for (int round = 0; round < 3; round++) begin
    misses.delete();
    for (int i = 0; i < 2 + 3 * round; i++) misses.push_back(set_line(20 + i, 1 + round));
    reads = u_home.dut_reads;
    first_miss = u_core.load_log.size();
    foreach (misses[i]) begin
      u_core.load(dw_at(misses[i], i % 8), random_be());
      for (int h = 0; h < 6; h++) u_core.load(dw_at(hits[urange(0, 7)], urange(0, 7)), random_be(), urange(0, 1));
    end
    u_core.load(dw_at(misses[0], 7));
    for (int h = 0; h < 20; h++) u_core.load(dw_at(hits[urange(0, 7)], urange(0, 7)), random_be());
    wait_idle();
    if (u_home.dut_reads != reads + 64'(misses.size())) begin
      fail($sformatf("round %0d: %0d reads for %0d missed lines", round, u_home.dut_reads - reads, misses.size()));
    end

    first_miss_answer = '1;
    last_hit_answer = 0;
    hit_count = 0;
    overtaken = 0;
    for (int i = first_miss; i < u_core.load_log.size(); i++) begin
      is_hit = 1'b1;
      foreach (misses[m]) if (line_of_dw(u_core.load_log[i].dw) == misses[m]) is_hit = 1'b0;
      if (is_hit) begin
        hit_count++;
        if (u_core.load_log[i].answered - u_core.load_log[i].accepted != 3) begin
          fail($sformatf("hit at 0x%h under misses answered after %0d cycles, expected 3",
                         dw_address(u_core.load_log[i].dw), u_core.load_log[i].answered - u_core.load_log[i].accepted));
        end
        if (u_core.load_log[i].answered > last_hit_answer) last_hit_answer = u_core.load_log[i].answered;
      end else if (u_core.load_log[i].answered < first_miss_answer) begin
        first_miss_answer = u_core.load_log[i].answered;
      end
      for (int j = first_miss; j < i; j++) begin
        if (u_core.load_log[j].accepted > u_core.load_log[i].accepted) overtaken++;
      end
    end
    if (hit_count == 0 || last_hit_answer >= first_miss_answer) fail("setup: the hits were not all answered before the first fill");
    if (overtaken == 0) fail("loads were answered in acceptance order although misses were outstanding");
    info($sformatf("round %0d: %0d hits answered in 3 cycles under %0d misses", round, hit_count, misses.size()));
  end
  finish_test();
endtask

// two misses to one line send one request, and a store joining RD_SHARED follows its grant
task automatic test_miss_merge_line();
  line_t a;
  line_t b;
  line_t c;
  line_t d;
  line_t e;
  longint unsigned base_loads;
  longint unsigned base_stores;
  u_home.credit_hold_permille = 0;
  u_home.miss_latency_min = 80;
  u_home.miss_latency_max = 80;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  a = set_line(26, 0);
  b = set_line(27, 0);
  c = set_line(28, 0);
  d = set_line(29, 0);
  e = set_line(30, 0);

  // load and load
  for (int dw = 0; dw < 8; dw++) u_core.load(dw_at(a, 7 - dw), random_be());
  wait_idle();
  if (u_home.reads_of(a) != 1) fail($sformatf("eight loads missing on one line sent %0d reads", u_home.reads_of(a)));

  // load, then a store that joins the RD_SHARED, granted E
  base_loads = u_core.loads_accepted;
  u_core.load(dw_at(b, 0));
  u_core.store(dw_at(b, 3), random_be(), 2, base_loads + 1, 0);
  u_core.control(CtrlFence);
  u_core.load(dw_at(b, 3));
  wait_idle();
  if (u_home.reads_of(b) != 1 || u_home.unique_reads_of(b) != 0) begin
    fail($sformatf("a store joining an RD_SHARED granted E sent %0d reads (%0d unique), expected 1 and 0",
                   u_home.reads_of(b), u_home.unique_reads_of(b)));
  end

  // the same with a peer holding the line, so the grant is S and the store sends RD_UNIQUE
  u_peer0.load(dw_at(c, 1));
  wait_idle();
  base_loads = u_core.loads_accepted;
  u_core.load(dw_at(c, 0));
  u_core.store(dw_at(c, 5), random_be(), 2, base_loads + 1, 0);
  u_core.control(CtrlFence);
  u_core.load(dw_at(c, 5));
  wait_idle();
  if (u_home.reads_of(c) != 2 || u_home.unique_reads_of(c) != 1) begin
    fail($sformatf("a store joining an RD_SHARED granted S sent %0d reads (%0d unique), expected 2 and 1",
                   u_home.reads_of(c), u_home.unique_reads_of(c)));
  end
  u_peer1.load(dw_at(c, 5));
  wait_idle();

  // store miss, then a load of the line joins its RD_UNIQUE
  base_stores = u_core.stores_accepted;
  u_core.store(dw_at(d, 2), 8'h3c);
  u_core.load(dw_at(d, 2), 8'hff, 30, 0, base_stores + 1);
  u_core.load(dw_at(d, 6), 8'hff, 0, 0, base_stores + 1);
  wait_idle();
  if (u_home.reads_of(d) != 1 || u_home.unique_reads_of(d) != 1) begin
    fail($sformatf("a load joining an RD_UNIQUE sent %0d reads (%0d unique), expected 1 and 1", u_home.reads_of(d),
                   u_home.unique_reads_of(d)));
  end

  // two stores to different rows of one line
  u_core.store(dw_at(e, 0));
  u_core.store(dw_at(e, 7), 8'h81);
  u_core.control(CtrlFence);
  wait_idle();
  if (u_home.reads_of(e) != 1) fail($sformatf("two store misses to one line sent %0d reads", u_home.reads_of(e)));
  u_peer0.load(dw_at(e, 0));
  u_peer0.load(dw_at(e, 7));
  wait_idle();
  finish_test();
endtask

// Design review DR9: a store accepted into an empty store buffer behind a spin loop of loads on
// its way is in its line 39 cycles after its acceptance (Interface, section Stores). The probe
// goes out that many cycles after the store is accepted (+drain_window), and the loop must still
// be running when the snoop is sent.
task automatic test_drain_starvation();
  int unsigned window;
  int unsigned spin;
  string where;
  line_t lines[$];
  line_t x;
  line_t spin_line;
  dw_t target;
  logic [7:0] be;
  longint unsigned base_loads;
  longint unsigned base_stores;
  longint unsigned loads_at_store;
  longint unsigned last_spin_load;
  int first_snoop;
  int snoop;
  window = 39;
  spin = 2000;
  void'($value$plusargs("drain_window=%d", window));
  u_home.credit_hold_permille = 0;
  apply_reset(4);
  for (int k = 0; k < 8; k++) lines.push_back(way_line(5, k));
  for (int trial = 0; trial < 16; trial++) begin
    x = lines[trial % 8];
    spin_line = (trial < 8) ? x : lines[(trial + 1) % 8];
    for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(x, dw));
    if (spin_line != x) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(spin_line, dw));
    u_core.control(CtrlFence);
    wait_idle();

    base_loads = u_core.loads_accepted;
    base_stores = u_core.stores_accepted;
    target = dw_at(x, (trial * 3) % 8);
    be = 8'h01 << (trial % 8);
    for (int i = 0; i < int'(spin); i++) u_core.load(dw_at(spin_line, (trial * 3 + i / 4) % 8));
    u_core.store(target, be, 0, base_loads + 40, 0);
    wait_stores(base_stores + 1);
    loads_at_store = u_core.loads_accepted;
    wait_cycles(window);
    if (u_core.loads_accepted - loads_at_store < 64'(window / 2) || u_core.load_queue.size() == 0) begin
      fail($sformatf("setup: the spin loop took %0d loads in %0d cycles or ended before the probe",
                     u_core.loads_accepted - loads_at_store, window));
    end

    // the snoop takes the line with whatever has been written into it, while the loop goes on
    first_snoop = u_home.snoop_log.size();
    u_home.probe(x);
    wait_idle();
    snoop = last_snoop_of(x, first_snoop);
    if (snoop < 0 || !u_home.snoop_log[snoop].data) fail("setup: the probe of the stored line brought no data");
    last_spin_load = 0;
    for (int i = u_core.load_log.size() - 1; i >= 0 && last_spin_load == 0; i--) begin
      if (line_of_dw(u_core.load_log[i].dw) == spin_line) last_spin_load = u_core.load_log[i].accepted;
    end
    if (last_spin_load <= u_home.snoop_log[snoop].sent) begin
      fail($sformatf("setup: the spin loop ended in cycle %0d, before the probe was sent in cycle %0d", last_spin_load,
                     u_home.snoop_log[snoop].sent));
    end
    if (pending_bytes(target, be) != 0) begin
      where = either(spin_line == x, "its line", "another line of its way");
      fail($sformatf({"trial %0d: a store to 0x%h was not in its line when probed %0d cycles after acceptance, with a spin ",
                      "loop of loads on %s still running (the interface bound is 39 cycles)"},
                     trial, dw_address(target), window, where));
    end
  end
  finish_test();
endtask

// design review DR9: after reset, eight lines of one set stay resident
task automatic check_no_new_reads(line_t lines[$], string when);
  foreach (lines[i]) begin
    if (u_home.reads_of(lines[i]) != 1) begin
      fail($sformatf("line 0x%h was read %0d times %s, so it did not stay resident", lines[i],
                     u_home.reads_of(lines[i]), when));
    end
  end
endtask

task automatic test_warmup_spread();
  line_t region[$];
  line_t others[$];
  longint unsigned write_backs;
  u_home.credit_hold_permille = 0;

  // loads, with lines of neighbouring sets in between
  apply_reset(4);
  for (int tag = 0; tag < 8; tag++) region.push_back(set_line(20, tag));
  for (int set = 21; set < 25; set++) others.push_back(set_line(set, 0));
  foreach (region[i]) begin
    u_core.load(dw_at(region[i], 0));
    u_core.load(dw_at(others[i % 4], i));
  end
  wait_idle();
  foreach (region[i]) for (int dw = 0; dw < 8; dw++) u_core.load(dw_at(region[i], dw));
  foreach (others[i]) u_core.load(dw_at(others[i], 7));
  wait_idle();
  check_no_new_reads(region, "after loads from reset");
  check_no_new_reads(others, "after loads from reset");

  // stores, all misses in flight together
  apply_reset(3);
  region.delete();
  for (int tag = 0; tag < 8; tag++) region.push_back(set_line(44, 8 + tag));
  foreach (region[i]) u_core.store(dw_at(region[i], i), random_be());
  u_core.store(dw_at(set_line(45, 8), 0));
  u_core.control(CtrlFence);
  wait_idle();
  write_backs = u_home.dut_write_backs;
  foreach (region[i]) for (int dw = 0; dw < 8; dw++) u_core.load(dw_at(region[i], dw));
  wait_idle();
  check_no_new_reads(region, "after stores from reset");
  if (u_home.dut_write_backs != write_backs) fail("a line of the warmed set was written back");

  // loads and stores mixed, eight misses to the set at once
  apply_reset(2);
  region.delete();
  for (int tag = 0; tag < 8; tag++) region.push_back(set_line(9, 16 + tag));
  foreach (region[i]) begin
    if (i % 2 == 0) u_core.load(dw_at(region[i], 1));
    else u_core.store(dw_at(region[i], 1));
  end
  u_core.control(CtrlFence);
  wait_idle();
  foreach (region[i]) for (int dw = 0; dw < 8; dw++) u_core.load(dw_at(region[i], dw), random_be());
  wait_idle();
  check_no_new_reads(region, "after mixed misses from reset");
  finish_test();
endtask

// one probe and the exact outcome, then the state the line was left in
task automatic probe_and_expect(line_t line, bit inval, adl_mesi_e state, bit data, string what);
  int first_snoop;
  int index;
  longint unsigned data_beats;
  int waited;
  first_snoop = u_home.snoop_log.size();
  data_beats = u_home.dut_snoop_data;
  u_home.probe(line, inval);
  waited = 0;
  while (last_snoop_of(line, first_snoop) < 0) begin
    @(posedge clk);
    if (++waited > 400) fail($sformatf("%s: no SNP_RSP within 400 cycles", what));
  end
  index = last_snoop_of(line, first_snoop);
  if (u_home.snoop_log[index].state != state || u_home.snoop_log[index].data != data) begin
    fail($sformatf("%s: %s answered %s with data %0d, expected %s with data %0d", what,
                   either(inval != 0, "SNP_INVAL", "SNP_SHARED"), u_home.snoop_log[index].state.name(),
                   u_home.snoop_log[index].data, state.name(), data));
  end
  while (data && u_home.dut_snoop_data == data_beats && waited < 400) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(20);
  if (u_home.dut_snoop_data != data_beats + longint'(data)) fail($sformatf("%s: %0d snoop data beats, expected %0d", what,
                                                                  u_home.dut_snoop_data - data_beats, data));
endtask

task automatic expect_state_after_snoop(line_t line, adl_mesi_e state, string what);
  int unsigned reads;
  int unsigned uniques;
  reads = u_home.reads_of(line);
  u_core.load(dw_at(line, 4));
  wait_idle();
  if (state == MesiI && u_home.reads_of(line) != reads + 1) fail($sformatf("%s: the line answered I still hit", what));
  if (state == MesiS) begin
    if (u_home.reads_of(line) != reads) fail($sformatf("%s: the line answered S missed", what));
    uniques = u_home.unique_reads_of(line);
    u_core.store(dw_at(line, 4), 8'h10);
    u_core.control(CtrlFence);
    wait_idle();
    if (u_home.unique_reads_of(line) != uniques + 1) fail($sformatf("%s: a store to the line answered S sent no RD_UNIQUE", what));
  end
endtask

// make a dirty line of a set leave through its write-back entry by loading other lines of the set
task automatic evict_dirty(line_t line, int unsigned set, int unsigned first_tag);
  for (int tag = 0; tag < 24 && !u_home.write_back_open(line); tag++) begin
    u_core.load(dw_at(set_line(set, first_tag + tag), 0));
    wait_core_idle();
    wait_cycles(10);
  end
  if (!u_home.write_back_open(line)) fail($sformatf("setup: line 0x%h was not written back after 24 conflicting fills", line));
endtask

task automatic test_snoop_outcomes();
  line_t line;
  string what;
  longint unsigned late;
  u_home.credit_hold_permille = 0;

  // dirty lines in write-back entries whose data beats wait for credits the home node never returned
  u_home.hold_dat_wb = 1'b1;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  late = u_home.late_write_backs;
  for (int inval = 0; inval < 2; inval++) begin
    line = set_line(45 + inval, 0);
    what = $sformatf("write-back entry with its data held, %s", either(inval != 0, "SNP_INVAL", "SNP_SHARED"));
    u_core.store(dw_at(line, 2));
    u_core.control(CtrlFence);
    wait_agents();
    evict_dirty(line, 45 + inval, 1);
    probe_and_expect(line, inval[0], MesiI, 1'b1, what);
  end
  u_home.hold_dat_wb = 1'b0;
  wait_idle();
  if (u_home.late_write_backs != late + 2) begin
    fail($sformatf("%0d of the 2 write-backs that followed their snoop data were dropped", u_home.late_write_backs - late));
  end
  for (int inval = 0; inval < 2; inval++) expect_state_after_snoop(set_line(45 + inval, 0), MesiI, "write-back entry");

  for (int inval = 0; inval < 2; inval++) begin
    // M
    line = set_line(40, inval);
    what = $sformatf("M line, %s", either(inval != 0, "SNP_INVAL", "SNP_SHARED"));
    u_core.store(dw_at(line, 0));
    u_core.store(dw_at(line, 5), 8'h0f);
    u_core.control(CtrlFence);
    wait_idle();
    probe_and_expect(line, inval[0], (inval != 0) ? MesiI : MesiS, 1'b1, what);
    expect_state_after_snoop(line, (inval != 0) ? MesiI : MesiS, what);

    // E
    line = set_line(41, inval);
    what = $sformatf("E line, %s", either(inval != 0, "SNP_INVAL", "SNP_SHARED"));
    u_core.load(dw_at(line, 0));
    wait_idle();
    if (u_home.last_fill_state != MesiE) fail($sformatf("%s: setup: the line was granted %s", what, u_home.last_fill_state.name()));
    probe_and_expect(line, inval[0], (inval != 0) ? MesiI : MesiS, 1'b0, what);
    expect_state_after_snoop(line, (inval != 0) ? MesiI : MesiS, what);

    // S
    line = set_line(42, inval);
    what = $sformatf("S line, %s", either(inval != 0, "SNP_INVAL", "SNP_SHARED"));
    u_peer0.load(dw_at(line, 0));
    wait_idle();
    u_core.load(dw_at(line, 0));
    wait_idle();
    if (u_home.last_fill_state != MesiS) fail($sformatf("%s: setup: the line was granted %s", what, u_home.last_fill_state.name()));
    probe_and_expect(line, inval[0], (inval != 0) ? MesiI : MesiS, 1'b0, what);
    expect_state_after_snoop(line, (inval != 0) ? MesiI : MesiS, what);

    // never held
    line = set_line(43, inval);
    what = $sformatf("absent line, %s", either(inval != 0, "SNP_INVAL", "SNP_SHARED"));
    probe_and_expect(line, inval[0], MesiI, 1'b0, what);
    expect_state_after_snoop(line, MesiI, what);

    // E line evicted silently
    line = set_line(44, 40 * inval);
    what = $sformatf("clean line evicted, %s", either(inval != 0, "SNP_INVAL", "SNP_SHARED"));
    u_core.load(dw_at(line, 0));
    wait_idle();
    for (int tag = 1; tag <= 16; tag++) begin
      u_core.load(dw_at(set_line(44, 16 * inval + tag), 0));
      wait_idle();
    end
    probe_and_expect(line, inval[0], MesiI, 1'b0, what);
    expect_state_after_snoop(line, MesiI, what);

    // dirty line in its write-back entry, data taken and WB_ACK late
    line = set_line(47 + inval, 0);
    what = $sformatf("write-back entry waiting for WB_ACK, %s", either(inval != 0, "SNP_INVAL", "SNP_SHARED"));
    u_core.store(dw_at(line, 6), 8'hf0);
    u_core.control(CtrlFence);
    wait_idle();
    u_home.ack_delay = 400;
    evict_dirty(line, 47 + inval, 1);
    for (int waited = 0; u_home.holder(line, AgentDut) == HoldOwned; waited++) begin
      if (waited > 400) fail($sformatf("%s: setup: the write-back data did not arrive", what));
      @(posedge clk);
    end
    u_home.ack_delay = 0;
    if (!u_home.write_back_open(line)) fail($sformatf("%s: setup: the WB_ACK came before the probe", what));
    probe_and_expect(line, inval[0], MesiI, 1'b1, what);
    wait_idle();
    expect_state_after_snoop(line, MesiI, what);
  end
  finish_test();
endtask

// a snoop meeting the drain of a store to its line: the store is never lost
task automatic test_snoop_vs_drain();
  line_t line;
  int unsigned row;
  int trial;
  int unsigned uniques;
  int refetched;
  int in_snoop_data;
  int unsigned gap;
  longint unsigned base_stores;
  u_home.credit_hold_permille = 0;
  u_peer0.snoop_delay_max = 1;
  u_peer1.snoop_delay_max = 1;
  apply_reset(4);
  trial = 0;
  refetched = 0;
  in_snoop_data = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int dirty = 0; dirty < 2; dirty++) begin
      for (int offset = -7; offset < 12; offset++) begin
        line = set_line(16 + trial % 24, 1 + trial / 24);
        row = trial % 4;
        if (dirty != 0) begin
          u_core.store(dw_at(line, 7 - row), 8'h01);
          u_core.control(CtrlFence);
        end else begin
          u_core.load(dw_at(line, 0));
        end
        wait_idle();
        if (dirty == 0 && u_home.last_fill_state != MesiE) fail("setup: a line was not granted E");

        // A full row drains at once. The snoop is sent up to seven cycles before the stores or
        // up to eleven cycles after them.
        uniques = u_home.unique_reads_of(line);
        base_stores = u_core.stores_accepted;
        gap = (offset < 0) ? -offset - 1 : 0;
        u_core.store(dw_at(line, 2 * row), 8'hff, gap);
        u_core.store(dw_at(line, 2 * row + 1));
        if (offset >= 0) begin
          wait_stores(base_stores + 2);
          wait_cycles(offset);
        end
        if (kind == 2) u_peer1.store(dw_at(line, 2 * row + 1), 8'hf0);
        else u_home.probe(line, kind[0]);
        wait_idle();
        if (pending_bytes(dw_at(line, 2 * row), 8'hff) == 0) in_snoop_data++;

        u_core.control(CtrlFence);
        wait_idle();
        if (u_home.unique_reads_of(line) != uniques) refetched++;
        u_peer0.load(dw_at(line, 2 * row));
        u_peer0.load(dw_at(line, 2 * row + 1));
        wait_idle();
        trial++;
      end
    end
  end
  info($sformatf("%0d trials: store data carried by the snoop in %0d, line fetched again for the store in %0d", trial,
                 in_snoop_data, refetched));
  if (in_snoop_data == 0 || refetched == 0) fail("setup: the sweep did not reach both orders of snoop and drain");
  finish_test();
endtask

// store-to-load forwarding in program order, with loads and stores paired in one cycle
task automatic forward_sequence(line_t hit_lines[$], line_t miss_line, int unsigned count);
  longint unsigned loads;
  longint unsigned stores;
  dw_t dw;
  dw_t fill_dw;
  int unsigned pick;
  int unsigned gap;
  loads = u_core.loads_accepted;
  stores = u_core.stores_accepted;
  for (int unsigned i = 0; i < count; i++) begin
    if (chance(250)) dw = dw_at(miss_line, urange(0, 3));
    else dw = dw_at(hit_lines[0], urange(0, 3));
    pick = urange(0, 999);
    gap = chance(700) ? 0 : urange(1, 9);
    if (pick < 300) begin
      u_core.store(dw, random_be(), gap, loads, stores);
      stores++;
    end else if (pick < 650) begin
      u_core.load(dw, random_be(), gap, loads, stores);
      loads++;
    end else if (pick < 900) begin
      u_core.store(dw, random_be(), gap, loads, stores);
      u_core.load(dw, chance(300) ? 8'hff : random_be(), gap, loads, stores);
      stores++;
      loads++;
    end else begin
      // other rows keep four or more entries occupied so entries of one row drain under new stores
      fill_dw = dw_at(hit_lines[1 + urange(0, hit_lines.size() - 2)], urange(0, 7));
      u_core.store(fill_dw, 8'h01 << urange(0, 7), 0, loads, stores);
      stores++;
    end
  end
endtask

task automatic test_store_forwarding();
  line_t hit_lines[$];
  longint unsigned pairs;
  u_home.credit_hold_permille = 100;
  apply_reset(4);
  for (int k = 0; k < 6; k++) hit_lines.push_back(set_line(56 + k, 0));
  foreach (hit_lines[k]) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(hit_lines[k], dw));
  u_core.control(CtrlFence);
  wait_idle();

  // byte overlays on one row, loads fully and partly covered
  u_core.store(dw_at(hit_lines[0], 0), 8'h0f);
  u_core.load(dw_at(hit_lines[0], 0), 8'h0f, 0, 0, u_core.stores_accepted + 1);
  u_core.load(dw_at(hit_lines[0], 0), 8'hff, 0, 0, u_core.stores_accepted + 1);
  u_core.load(dw_at(hit_lines[0], 0), 8'hf0, 0, 0, u_core.stores_accepted + 1);
  wait_idle();

  pairs = u_core.same_cycle_overlaps;
  for (int round = 0; round < 4; round++) begin
    forward_sequence(hit_lines, set_line(62, round), 600);
    if (round % 2 == 1) u_core.control(CtrlFence);
    wait_idle();
  end
  info($sformatf("store and load to one doubleword with common bytes accepted in the same cycle: %0d",
                 u_core.same_cycle_overlaps - pairs));
  if (u_core.same_cycle_overlaps - pairs < 20) fail("setup: fewer than 20 same-cycle store and load pairs were accepted");
  finish_test();
endtask

// the core and both peers store to one line: every store lands and the core's fences complete
task automatic test_store_line_contention();
  line_t x;
  line_t pool[$];
  int unsigned worst;
  x = set_line(37, 0);
  pool.push_back(x);
  u_home.credit_hold_permille = 100;
  u_home.miss_latency_min = 2;
  u_home.miss_latency_max = 30;
  apply_reset(4);

  // directed bursts
  for (int i = 0; i < 60; i++) begin
    u_peer0.store(dw_at(x, urange(0, 7)), random_be());
    u_peer1.store(dw_at(x, urange(0, 7)), random_be());
    if (i % 3 == 0) u_peer0.load(dw_at(x, urange(0, 7)));
    if (i % 4 == 0) u_peer1.load(dw_at(x, urange(0, 7)));
  end
  for (int i = 0; i < 200; i++) begin
    u_core.store(dw_at(x, urange(0, 7)), random_be(), urange(0, 3));
    if (i % 2 == 0) u_core.load(dw_at(x, urange(0, 7)), random_be(), urange(0, 3));
  end
  u_core.control(CtrlFence);
  wait_idle();

  // the peers keep storing while the core stores and fences
  u_core.max_fence_latency = 0;
  u_peer0.pool = pool;
  u_peer1.pool = pool;
  u_peer0.store_permille = 800;
  u_peer1.store_permille = 800;
  u_peer0.op_permille = 500;
  u_peer1.op_permille = 500;
  for (int round = 0; round < 20; round++) begin
    for (int i = 0; i < 8; i++) u_core.store(dw_at(x, urange(0, 7)), random_be(), urange(0, 2));
    u_core.load(dw_at(x, urange(0, 7)));
    u_core.control(CtrlFence);
  end
  wait_core_idle();
  worst = u_core.max_fence_latency;
  info($sformatf("slowest fence under contention %0d cycles, peer ops %0d", worst,
                 u_peer0.loads_done + u_peer0.stores_done + u_peer1.loads_done + u_peer1.stores_done));
  if (worst > watchdog_limit) fail($sformatf("a fence took %0d cycles while the peers stored to its line", worst));
  finish_test();
endtask

// protocol model, case 2: an errored fill for an upgrade invalidates the S copy
task automatic test_protocol_errored_upgrade();
  line_t x;
  int first_snoop;
  longint unsigned snoops;
  longint unsigned errors;
  int unsigned reads;
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  x = set_line(18, 2);
  u_core.load(dw_at(x, 0));
  wait_idle();
  if (u_home.last_fill_state != MesiE) fail("setup: the line was not granted E");
  first_snoop = u_home.snoop_log.size();
  u_peer0.load(dw_at(x, 0));
  wait_idle();
  if (last_snoop_of(x, first_snoop) < 0 || u_home.snoop_log[last_snoop_of(x, first_snoop)].state != MesiS) begin
    fail("setup: the peer's read did not leave the line S in the core");
  end

  // the upgrade gets an errored fill and its store is dropped
  errors = u_home.error_acks;
  u_home.forced_errors.push_back(x);
  u_core.store(dw_at(x, 1), 8'h01);
  u_core.control(CtrlFence);
  wait_idle();
  if (u_home.error_acks != errors + 1) fail("setup: the errored upgrade fill got no COMP_ACK");

  // the directory no longer lists the core, so the peer's RD_UNIQUE does not snoop it
  snoops = u_home.dut_snoops;
  for (int dw = 0; dw < 8; dw++) u_peer1.store(dw_at(x, dw));
  wait_idle();
  if (u_home.dut_snoops != snoops) fail("setup: the home node snooped the core after its errored upgrade");
  reads = u_home.reads_of(x);
  for (int dw = 0; dw < 8; dw++) u_core.load(dw_at(x, dw));
  wait_idle();
  if (u_home.reads_of(x) != reads + 1) fail("the S copy survived an errored upgrade fill: the next load hit");
  finish_test();
endtask

// protocol model, case 3: write-backs waiting for REQ credits while reads are parked behind busy lines
task automatic test_protocol_writeback_credits();
  line_t dirty[$];
  line_t fresh[$];
  line_t parked[$];
  longint unsigned reads;
  u_home.credit_hold_permille = 0;
  u_home.req_depth = 1;
  u_home.miss_latency_min = 100;
  u_home.miss_latency_max = 100;
  apply_reset(4);
  for (int tag = 0; tag < 8; tag++) dirty.push_back(set_line(50, tag));
  for (int tag = 8; tag < 13; tag++) fresh.push_back(set_line(50, tag));
  parked.push_back(set_line(51, 0));
  parked.push_back(set_line(52, 0));
  foreach (dirty[i]) u_core.store(dw_at(dirty[i], i));
  u_core.control(CtrlFence);
  wait_idle();
  if (u_home.dut_write_backs != 0) fail("setup: a line of the full set was written back early");

  // the peers' transactions stay open until the core acknowledges the last fill into the set
  u_home.peer_hold[parked[0]] = 1'b1;
  u_home.peer_hold[parked[1]] = 1'b1;
  u_peer0.store(dw_at(parked[0], 0));
  u_peer1.store(dw_at(parked[1], 0));
  while (!u_home.busy.exists(parked[0]) || !u_home.busy.exists(parked[1])) @(posedge clk);

  // two reads parked behind the peers, then five store misses whose fills need dirty victims
  reads = u_home.dut_reads;
  u_core.load(dw_at(parked[0], 1));
  u_core.load(dw_at(parked[1], 1));
  foreach (fresh[i]) u_core.store(dw_at(fresh[i], 0));
  while (u_home.dut_reads < reads + 7) @(posedge clk);
  if (line_set(u_home.last_read_line) != 50) fail("setup: the last read was not a fill into the dirty set");
  u_home.peer_release_line = u_home.last_read_line;
  u_home.peer_release_armed = 1'b1;

  // With one REQ credit in the pool, the core holds at most one when the home node stops
  // returning them, and one more read uses it up.
  u_home.hold_req = 1'b1;
  u_core.load(dw_at(set_line(55, 0), 0));
  wait_cycles(400);
  if (u_home.dut_write_backs != 0) fail("setup: a write-back went out without a REQ credit");
  if (u_home.dut_fills - u_home.comp_acks == 0) fail("setup: no fill was waiting for a write-back entry");
  if (!u_home.peer_release_armed) fail("setup: the peers were released before the core acknowledged the last fill");

  // credits return and everything must complete
  u_home.hold_req = 1'b0;
  u_core.control(CtrlFence);
  wait_idle();
  if (u_home.dut_write_backs < 5) fail($sformatf("only %0d write-backs for five fills into a full dirty set",
                                                 u_home.dut_write_backs));
  foreach (parked[i]) u_peer0.load(dw_at(parked[i], 0));
  foreach (fresh[i]) u_peer1.load(dw_at(fresh[i], 0));
  wait_idle();
  finish_test();
endtask

// protocol model rules: a read sent before the COMP_ACK of the previous fill of the line, and a
// read from a core that the directory still lists after a silent eviction
task automatic test_protocol_read_before_ack();
  line_t x;
  line_t y;
  longint unsigned reads;
  longint unsigned acks;
  u_home.credit_hold_permille = 0;
  u_home.hold_rsp = 1'b1;
  apply_reset(4);
  x = set_line(53, 0);
  y = set_line(54, 0);

  // an errored fill whose COMP_ACK waits for an RSP credit, then the load again
  u_home.forced_errors.push_back(x);
  reads = u_home.dut_reads;
  acks = u_home.comp_acks;
  u_core.load(dw_at(x, 0));
  wait_core_idle();
  u_core.load(dw_at(x, 0));
  u_core.load(dw_at(x, 3), 8'h0f);
  wait_cycles(200);
  if (u_home.comp_acks != acks) fail("setup: a COMP_ACK was sent without an RSP credit");
  info($sformatf("reads of the line before its COMP_ACK: %0d", u_home.dut_reads - reads));
  u_home.hold_rsp = 1'b0;
  wait_idle();
  if (u_home.reads_of(x) != 2) fail($sformatf("the line was read %0d times, expected the errored read and one retry",
                                              u_home.reads_of(x)));
  u_core.load(dw_at(x, 0));
  wait_idle();

  // an E line dropped silently and read again while the directory lists the core as owner
  u_core.load(dw_at(y, 0));
  wait_idle();
  for (int tag = 1; tag <= 16; tag++) begin
    u_core.load(dw_at(set_line(54, tag), 0));
    wait_idle();
  end
  if (u_home.holder(y, AgentDut) != HoldOwned) fail("setup: the directory does not list the core as owner");
  u_core.load(dw_at(y, 1));
  wait_idle();
  if (u_home.reads_of(y) != 2) fail($sformatf("the silently evicted line was read %0d times, expected 2", u_home.reads_of(y)));
  finish_test();
endtask

// a reset after an SNP_RSP that announced data and after a WR_BACK, both before their data beats
task automatic test_reset_lost_data();
  line_t x;
  line_t y;
  int first_snoop;
  longint unsigned lost;
  x = set_line(57, 0);
  y = set_line(58, 0);
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  u_home.hold_dat_snp = 1'b1;
  u_home.hold_dat_wb = 1'b1;
  apply_reset(4);
  u_core.store(dw_at(x, 3));
  u_core.store(dw_at(y, 5), 8'h3c);
  u_core.control(CtrlFence);
  wait_idle();
  evict_dirty(y, 58, 1);

  first_snoop = u_home.snoop_log.size();
  u_peer0.load(dw_at(x, 3));
  for (int waited = 0; last_snoop_of(x, first_snoop) < 0; waited++) begin
    if (waited > 400) fail("setup: the peer's read was not snooped");
    @(posedge clk);
  end
  if (!u_home.snoop_log[last_snoop_of(x, first_snoop)].data) fail("setup: the SNP_RSP of the dirty line announced no data");
  wait_cycles(10);
  if (u_home.dut_snoop_data != 0 || !u_home.write_back_open(y)) fail("setup: a data beat left without a credit");

  // both lines are lost, and the L2 copies from before the stores are memory again
  lost = u_home.lost_at_reset;
  apply_reset(2);
  u_home.hold_dat_snp = 1'b0;
  u_home.hold_dat_wb = 1'b0;
  if (u_home.lost_at_reset != lost + 2) begin
    fail($sformatf("reset: %0d lines lost newer data, expected the 2 whose data beats never left", u_home.lost_at_reset - lost));
  end
  u_core.load(dw_at(x, 3));
  u_core.load(dw_at(y, 5));
  u_peer1.load(dw_at(x, 3));
  u_peer1.load(dw_at(y, 5));
  wait_idle();
  finish_test();
endtask

// a snoop of a dirty victim around its copy into the write-back entry, and a WB_ACK during the snoop's read
task automatic test_snoop_vs_victim();
  line_t victim;
  line_t incoming;
  string what;
  bit inval;
  bit probed;
  int unsigned offset;
  int unsigned ack_wait;
  int step;
  int fill_at;
  int snoop_at;
  int write_back_at;
  int ack_at;
  int data_at;
  int unsigned write_back_id;
  int unsigned snoop_id;
  int first_snoop;
  int index;
  adl_mesi_e state;
  bit data;
  int written_back;
  int entry_met;
  int ack_during_read;
  int before_write_back;
  int after_ack;
  int shared_answers;
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  written_back = 0;
  entry_met = 0;
  ack_during_read = 0;
  before_write_back = 0;
  after_ack = 0;
  shared_answers = 0;

  // one set per trial, so every set starts empty and its eight ways hold the eight stored lines
  for (int trial = 0; trial < int'(NumSets); trial++) begin
    offset = trial % 16;
    inval = (trial / 16) % 2 != 0;
    ack_wait = (trial >= 32) ? 40 : 0;
    victim = set_line(trial, 0);
    incoming = set_line(trial, 8);
    what = $sformatf("trial %0d (%s sent %0d cycles after the fill, WB_ACK delay %0d)", trial,
                     either(inval, "SNP_INVAL", "SNP_SHARED"), offset, ack_wait);

    // eight dirty lines, the victim least recently used
    for (int index_dw = 0; index_dw < 8; index_dw++) u_core.store(dw_at(victim, index_dw), random_be());
    for (int tag = 1; tag < 8; tag++) u_core.store(dw_at(set_line(trial, tag), tag % 8));
    u_core.control(CtrlFence);
    wait_idle();
    for (int tag = 1; tag < 8; tag++) begin
      u_core.load(dw_at(set_line(trial, tag), 0));
      wait_core_idle();
    end
    wait_idle();
    for (int tag = 0; tag < 8; tag++) begin
      if (u_home.reads_of(set_line(trial, tag)) != 1) fail($sformatf("%s: setup: line %0d of the set was not resident", what, tag));
    end

    // the ninth line of the set, and the probe at a fixed distance from its fill
    u_home.ack_delay = ack_wait;
    first_snoop = u_home.snoop_log.size();
    fill_at = -1;
    snoop_at = -1;
    write_back_at = -1;
    ack_at = -1;
    data_at = -1;
    write_back_id = 0;
    snoop_id = 0;
    probed = 1'b0;
    u_core.load(dw_at(incoming, 3));
    step = 0;
    do begin
      @(negedge clk);
      if (fill_valid && fill_at < 0) fill_at = step;
      if (fill_at >= 0 && !probed && step == fill_at + int'(offset)) begin
        u_home.probe(victim, inval);
        probed = 1'b1;
      end
      if (req_valid && req.op == ReqWrBack && req.addr == victim) begin
        write_back_at = step;
        write_back_id = 32'(req.id);
      end
      if (snp_valid && snp.addr == victim) begin
        snoop_at = step;
        snoop_id = 32'(snp.id);
      end
      if (dat_valid && dat.op == DatSnoop && snoop_at >= 0 && 32'(dat.id) == snoop_id && data_at < 0) data_at = step;
      if (ack_valid && write_back_at >= 0 && 32'(ack.id) == write_back_id && ack_at < 0) ack_at = step;
      if (++step > 4000) fail($sformatf("%s: the trial did not settle within 4000 cycles", what));
    end while (!probed || snoop_at < 0 || agents_busy() || !u_home.idle());
    wait_idle();
    u_home.ack_delay = 0;

    // outcome of the snoop
    index = last_snoop_of(victim, first_snoop);
    if (index < 0) fail($sformatf("%s: no SNP_RSP for the victim", what));
    state = u_home.snoop_log[index].state;
    data = u_home.snoop_log[index].data;
    if (inval && state != MesiI) fail($sformatf("%s: answered %s", what, state.name()));
    if (ack_at >= 0 && ack_at < snoop_at) begin
      after_ack++;
      if (state != MesiI || data) fail($sformatf("%s: snoop accepted %0d cycles after the WB_ACK answered %s with data %0d, expected I without data",
                                                 what, snoop_at - ack_at, state.name(), data));
    end else if (ack_at != snoop_at) begin
      if (!data) begin
        fail($sformatf("%s: snoop accepted with the write-back %s answered %s without data (WR_BACK at %0d, snoop at %0d, WB_ACK at %0d, fill at %0d)",
                       what, either(write_back_at >= 0, "unacknowledged", "not yet sent"), state.name(),
                       write_back_at, snoop_at, ack_at, fill_at));
      end
    end
    if (state == MesiS) shared_answers++;
    if (write_back_at >= 0) written_back++;
    if (write_back_at < 0 || snoop_at < write_back_at) before_write_back++;
    if (write_back_at >= 0 && write_back_at <= snoop_at && ack_at > snoop_at) begin
      entry_met++;
      if (data_at >= 0 && ack_at <= data_at) ack_during_read++;
    end
    if (data && data_at < 0) fail($sformatf("%s: SNP_RSP announced data but no snoop data beat followed", what));

    // directory and L2, then the line read back through the core
    if (u_home.owner_of(victim) >= 0) fail($sformatf("%s: agent %0d still owns the victim", what, u_home.owner_of(victim)));
    tb_model_pkg::check_line(victim, u_home.l2_line(victim), $sformatf("%s: L2 copy", what));
    for (int index_dw = 0; index_dw < 8; index_dw++) u_core.load(dw_at(victim, index_dw));
    wait_idle();
  end

  info($sformatf({"%0d trials: victim written back in %0d, snoop before the WR_BACK in %0d, snoop on the unacknowledged entry in %0d,",
                  " WB_ACK while the entry was read in %0d, snoop after the WB_ACK in %0d, SNP_SHARED answered S in %0d"},
                 NumSets, written_back, before_write_back, entry_met, ack_during_read, after_ack, shared_answers));
  if (written_back == 0) fail("setup: no victim of the sweep was written back");
  if (entry_met == 0) fail("setup: no snoop met a victim between its WR_BACK and its WB_ACK");
  if (ack_during_read == 0) fail("setup: no WB_ACK arrived between the snoop of its line and the snoop data beat");
  finish_test();
endtask

// a reset at a different cycle of a busy phase in each trial, then a short burst that must complete
task automatic test_reset_mid_traffic();
  localparam int BusyReq = 0;
  localparam int BusyFill = 1;
  localparam int BusyData = 2;
  localparam int BusySnoop = 3;
  localparam int BusyRsp = 4;
  line_t pool[$];
  line_t burst_lines[$];
  string names[5];
  int busy_at_reset[5];
  int valid_at_reset[5];
  bit busy[5];
  bit valid[5];
  int unsigned trials;
  int unsigned offset;
  bit offsets[int unsigned];
  longint unsigned start;
  longint unsigned loads;
  longint unsigned stores;
  longint unsigned answered;
  longint unsigned lost;
  int unsigned burst_loads;
  int unsigned burst_stores;
  int unsigned quiet;
  int unsigned misses;
  names = '{"REQ", "DAT in", "DAT out", "SNP", "RSP"};
  misses = 0;
  for (int c = 0; c < 5; c++) begin
    busy_at_reset[c] = 0;
    valid_at_reset[c] = 0;
  end
  for (int set = 0; set < 3; set++) begin
    for (int tag = 0; tag < 12; tag++) pool.push_back(set_line(40 + 7 * set, tag));
  end
  for (int k = 0; k < 4; k++) burst_lines.push_back(set_line(60 + k, 3));
  trials = 48;
  void'($value$plusargs("trials=%d", trials));
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  u_home.fill_error_permille = 0;
  lost = u_home.lost_at_reset;
  apply_reset(4);

  for (int trial = 0; trial < int'(trials); trial++) begin
    // knobs of the trial
    u_home.credit_hold_permille = (trial % 3 == 0) ? 0 : urange(100, 500);
    u_home.miss_latency_min = urange(4, 20);
    u_home.miss_latency_max = u_home.miss_latency_min + urange(0, 40);
    u_home.ack_delay = (trial % 2 == 0) ? urange(10, 60) : 0;

    // dirty lines in every set, so misses during the busy phase need write-backs
    for (int k = 0; k < 24; k++) u_core.store(dw_at(pool[(k * 5 + trial) % pool.size()], k % 8), 8'hff);
    u_core.control(CtrlFence);
    wait_idle();

    // busy phase: queues kept full, peers snooping the same lines
    restart_peers(pool, urange(60, 150));
    offset = 16 + 9 * trial + urange(0, 8);
    offsets[offset] = 1'b1;
    start = cycle;
    while (cycle - start < 64'(offset)) begin
      while (u_core.load_queue.size() + u_core.store_queue.size() < 32) begin
        // every third trial loads lines outside the pool, each once, so misses keep REQ sending
        // read requests up to the reset
        if (trial % 3 == 2) begin
          u_core.load(dw_at(set_line(misses % 16, 32 + misses / 16), 0));
          misses++;
        end else if (chance(450)) u_core.load(dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7)), random_be());
        else u_core.store(dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7)), random_be());
      end
      // In every third trial the home node also probes pool lines in the last six cycles, so that
      // snoops are queued and sent across the reset whatever the peers happen to request then.
      if (trial % 3 == 1 && cycle - start + 6 >= 64'(offset)) u_home.probe(pool[urange(0, pool.size() - 1)]);
      @(posedge clk);
    end

    // the sample is taken in the cycle in which rst_n falls, before it falls
    fork
      apply_reset(urange(1, 4));
      begin
        @(posedge clk);
        #2;
        valid[BusyReq] = req_valid;
        valid[BusyFill] = fill_valid;
        valid[BusyData] = dat_valid;
        valid[BusySnoop] = snp_valid;
        valid[BusyRsp] = rsp_valid;
        busy = valid;
        if (u_home.fill_queue.size() != 0) busy[BusyFill] = 1'b1;
        if (u_home.snoop_queue.size() != 0) busy[BusySnoop] = 1'b1;
        if (u_home.reads_in_flight != 0) busy[BusyReq] = 1'b1;
        if (u_home.snoops_unanswered() != 0) busy[BusyRsp] = 1'b1;
        for (int s = 0; s < 2 ** SnoopIdWidth; s++) begin
          if (u_home.snoops[s].valid && u_home.snoops[s].answered && u_home.snoops[s].data_due) busy[BusyData] = 1'b1;
        end
        for (int w = 0; w < 2 ** TxnIdWidth; w++) begin
          if (u_home.write_backs[w].requested) busy[BusyReq] = 1'b1;
          if (u_home.write_backs[w].requested && !u_home.write_backs[w].has_data) busy[BusyData] = 1'b1;
        end
        for (int c = 0; c < 5; c++) begin
          if (busy[c]) busy_at_reset[c]++;
          if (valid[c]) valid_at_reset[c]++;
        end
      end
    join
    restart_peers(pool, 40);

    // burst after the reset, answered from the model
    loads = u_core.loads_accepted;
    stores = u_core.stores_accepted;
    answered = u_core.loads_answered;
    // accesses queued or presented in the core at the reset go out after it, ahead of the burst
    burst_loads = u_core.load_queue.size() + (u_core.load_presented ? 1 : 0);
    burst_stores = u_core.store_queue.size() + (u_core.store_presented ? 1 : 0);
    for (int k = 0; k < 12; k++) begin
      if (k % 3 == 2) begin
        u_core.load(dw_at(burst_lines[k % 4], k % 8));
        burst_loads++;
      end else begin
        u_core.store(dw_at(burst_lines[k % 4], k % 8), random_be());
        burst_stores++;
      end
      u_core.load(dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7)));
      burst_loads++;
    end
    u_core.control(CtrlFence);
    quiet = 0;
    while (!u_core.idle()) begin
      if (quiet++ > 3000) fail($sformatf("trial %0d: the burst after the reset did not complete", trial));
      @(posedge clk);
    end
    if (u_core.loads_accepted - loads != 64'(burst_loads) || u_core.stores_accepted - stores != 64'(burst_stores) ||
        u_core.loads_answered - answered != 64'(burst_loads)) begin
      fail($sformatf("trial %0d: burst of %0d loads and %0d stores ended with %0d accepted, %0d answered and %0d stores",
                     trial, burst_loads, burst_stores, u_core.loads_accepted - loads, u_core.loads_answered - answered,
                     u_core.stores_accepted - stores));
    end
    u_peer0.op_permille = 0;
    u_peer1.op_permille = 0;
    wait_idle();
  end

  info($sformatf("%0d resets at %0d different offsets, %0d lines lost newer data", trials, offsets.num(),
                 u_home.lost_at_reset - lost));
  for (int c = 0; c < 5; c++) begin
    info($sformatf("%s busy at %0d resets, valid in the reset cycle at %0d", names[c], busy_at_reset[c], valid_at_reset[c]));
    if (busy_at_reset[c] == 0) fail($sformatf("setup: %s was never busy at a reset", names[c]));
    if (valid_at_reset[c] == 0) fail($sformatf("setup: %s was never valid in a reset cycle", names[c]));
  end
  if (offsets.num() < 40) fail($sformatf("setup: only %0d different reset offsets", offsets.num()));
  finish_test();
endtask

`ADL_TEST(smoke, test_smoke())
`ADL_TEST(reset_first_access, test_reset_first_access())
`ADL_TEST(link_credit_start, test_link_credit_start())
`ADL_TEST(miss_behind_writeback, test_miss_behind_writeback())
`ADL_TEST(store_upgrade_shared, test_store_upgrade_shared())
`ADL_TEST(load_hit_latency, test_load_hit_latency())
`ADL_TEST(inplace_stream, test_inplace_stream())
`ADL_TEST(copy_stream, test_copy_stream())
`ADL_TEST(random_hit_stream, test_random_hit_stream())
`ADL_TEST(streaming_miss, test_streaming_miss())
`ADL_TEST(snoop_flood, test_snoop_flood())
`ADL_TEST(fill_error_waiters, test_fill_error_waiters())
`ADL_TEST(fence_order, test_fence_order())
`ADL_TEST(control_error_ops, test_control_error_ops())
`ADL_TEST(regs_access, test_regs_access())
`ADL_TEST(random_plain, test_random(1'b0))
`ADL_TEST(random_reset, test_random(1'b1))
`ADL_TEST(load_replay_younger_store, test_load_replay_younger_store())
`ADL_TEST(hit_under_miss, test_hit_under_miss())
`ADL_TEST(miss_merge_line, test_miss_merge_line())
`ADL_TEST(drain_starvation, test_drain_starvation())
`ADL_TEST(warmup_spread, test_warmup_spread())
`ADL_TEST(snoop_outcomes, test_snoop_outcomes())
`ADL_TEST(snoop_vs_drain, test_snoop_vs_drain())
`ADL_TEST(store_forwarding, test_store_forwarding())
`ADL_TEST(store_line_contention, test_store_line_contention())
`ADL_TEST(protocol_errored_upgrade, test_protocol_errored_upgrade())
`ADL_TEST(protocol_writeback_credits, test_protocol_writeback_credits())
`ADL_TEST(protocol_read_before_ack, test_protocol_read_before_ack())
`ADL_TEST(reset_lost_data, test_reset_lost_data())
`ADL_TEST(load_vs_pressure_drain, test_load_vs_pressure_drain())
`ADL_TEST(wait_pool_full, test_wait_pool_full())
`ADL_TEST(snoop_vs_victim, test_snoop_vs_victim())
`ADL_TEST(reset_mid_traffic, test_reset_mid_traffic())
