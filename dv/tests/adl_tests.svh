localparam int unsigned BaseLine = 32'h0000_4000;

// register map
localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
localparam logic [ApbAddrWidth-1:0] RegBuild = 12'h004;
localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
localparam logic [ApbAddrWidth-1:0] RegControl = 12'h00c;
localparam logic [ApbAddrWidth-1:0] RegFillError = 12'h010;
localparam logic [ApbAddrWidth-1:0] RegLoads = 12'h03c;
localparam logic [ApbAddrWidth-1:0] RegStores = 12'h040;
localparam logic [ApbAddrWidth-1:0] RegDataEnables = 12'h044;
localparam logic [ApbAddrWidth-1:0] RegTagEnables = 12'h048;
localparam logic [ApbAddrWidth-1:0] RegGatedCycles = 12'h04c;
localparam logic [ApbAddrWidth-1:0] RegStoreDrops = 12'h050;
localparam logic [ApbAddrWidth-1:0] RegFillErrors = 12'h054;
localparam logic [ApbAddrWidth-1:0] RegMshrBusy = 12'h058;
localparam logic [ApbAddrWidth-1:0] RegCycles = 12'h05c;
localparam logic [ApbAddrWidth-1:0] RegLastMapped = 12'h05c;
localparam logic [ApbDataWidth-1:0] IdValue = 32'h4144_4c01;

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

task automatic expect_read(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] expected, string name);
  logic [ApbDataWidth-1:0] data;
  bit error;
  u_apb.read(address, data, error);
  if (error) fail($sformatf("read of %s raised PSLVERR", name));
  if (data != expected) fail($sformatf("%s reads %08h, expected %08h", name, data, expected));
endtask

task automatic read_register(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data);
  bit error;
  u_apb.read(address, data, error);
  if (error) fail($sformatf("read of register 0x%03h raised PSLVERR", address));
endtask

task automatic expect_error(bit write, logic [ApbAddrWidth-1:0] address);
  logic [ApbDataWidth-1:0] data;
  bit error;
  if (write) u_apb.write(address, 32'hffff_ffff, error);
  else u_apb.read(address, data, error);
  if (!error) fail($sformatf("%s of 0x%03h did not raise PSLVERR", write ? "write" : "read", address));
  if (!write && data != '0) fail($sformatf("read of 0x%03h with PSLVERR returned %08h", address, data));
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

// BEGIN, COMMIT and ABORT answer ERROR and change nothing
task automatic test_control_error_ops();
  line_t a;
  a = set_line(33, 0);
  apply_reset(4);
  u_core.control(CtrlBegin);
  u_core.store(dw_at(a, 0));
  u_core.control(CtrlCommit);
  u_core.control(CtrlAbort, 8'h5a);
  u_core.control(CtrlBegin);
  u_core.control(CtrlBegin);
  u_core.store(dw_at(a, 1));
  u_core.control(CtrlFence);
  wait_idle();
  expect_read(RegStatus, 32'h0, "STATUS after control ops");

  // the stores were plain, so a peer sees them at once
  u_peer0.load(dw_at(a, 0));
  u_peer0.load(dw_at(a, 1));
  wait_idle();
  u_core.irq_permille = 200;
  u_core.control(CtrlBegin);
  for (int i = 0; i < 20; i++) u_core.load(dw_at(a, i % 8), 8'hff, urange(0, 3));
  wait_idle();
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

// random plain traffic with peers, backpressure, fill errors, irq and optional resets
task automatic test_random(bit with_resets);
  line_t pool[$];
  int unsigned ops;
  int unsigned resets;
  longint unsigned reset_at[$];
  dw_t dw;
  int unsigned pick;
  ops = 4000;
  void'($value$plusargs("ops=%d", ops));
  for (int set = 0; set < 3; set++) for (int tag = 0; tag < 10; tag++) pool.push_back(set_line(17 * set + 1, tag));
  for (int i = 0; i < 6; i++) pool.push_back(set_line(50 + i, 3));

  u_home.credit_hold_permille = 300;
  u_home.fill_error_permille = 10;
  u_home.miss_latency_min = 2;
  u_home.miss_latency_max = 60;
  u_core.irq_permille = 5;
  void'($value$plusargs("credit_hold=%d", u_home.credit_hold_permille));
  void'($value$plusargs("fill_error=%d", u_home.fill_error_permille));
  apply_reset(4);
  u_peer0.pool = pool;
  u_peer1.pool = pool;
  u_peer0.op_permille = 60;
  u_peer1.op_permille = 60;

  resets = with_resets ? 3 : 0;
  for (int unsigned r = 0; r < resets; r++) reset_at.push_back(longint'(urange(50, ops * 4 / 10)));
  reset_at.sort();
  for (int unsigned i = 0; i < ops; i++) begin
    dw = dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7));
    pick = urange(0, 999);
    if (pick < 470) u_core.load(dw, random_be(), chance(500) ? 0 : urange(0, 3));
    else if (pick < 940) u_core.store(dw, random_be(), chance(500) ? 0 : urange(0, 3));
    else if (pick < 980) u_core.control(CtrlFence);
    else if (pick < 990) u_core.control(CtrlBegin);
    else if (pick < 995) u_core.control(CtrlCommit);
    else u_core.control(CtrlAbort);
  end

  foreach (reset_at[r]) begin
    wait_accepts(reset_at[r]);
    apply_reset(urange(1, 4));
    u_peer0.pool = pool;
    u_peer1.pool = pool;
    u_peer0.op_permille = 60;
    u_peer1.op_permille = 60;
  end
  wait_idle();
  finish_test();
endtask

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "reset_first_access": test_reset_first_access();
    "link_credit_start": test_link_credit_start();
    "miss_behind_writeback": test_miss_behind_writeback();
    "store_upgrade_shared": test_store_upgrade_shared();
    "load_hit_latency": test_load_hit_latency();
    "inplace_stream": test_inplace_stream();
    "copy_stream": test_copy_stream();
    "random_hit_stream": test_random_hit_stream();
    "streaming_miss": test_streaming_miss();
    "snoop_flood": test_snoop_flood();
    "fill_error_waiters": test_fill_error_waiters();
    "fence_order": test_fence_order();
    "control_error_ops": test_control_error_ops();
    "regs_access": test_regs_access();
    "random_plain": test_random(1'b0);
    "random_reset": test_random(1'b1);
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
