// register map
localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
localparam logic [ApbAddrWidth-1:0] RegBuild = 12'h004;
localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
localparam logic [ApbAddrWidth-1:0] RegControl = 12'h00c;
localparam logic [ApbAddrWidth-1:0] RegFillError = 12'h010;
localparam logic [ApbAddrWidth-1:0] RegLastAbort = 12'h014;
localparam logic [ApbAddrWidth-1:0] RegLastAbortLine = 12'h018;
localparam logic [ApbAddrWidth-1:0] RegLastAbortLineHi = 12'h01c;
localparam logic [ApbAddrWidth-1:0] RegAborts = 12'h020;
localparam logic [ApbAddrWidth-1:0] RegCommits = 12'h038;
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
localparam logic [ApbDataWidth-1:0] IdValue = 32'h4144_4c10;
localparam int unsigned NumRegs = 24;

// A conditional between string literals of different lengths pads the shorter one, so text
// choices go through string arguments.
function automatic string either(bit condition, string yes, string no);
  return condition ? yes : no;
endfunction

typedef enum int {
  AccessRo,
  AccessRw,
  AccessRw1c
} reg_access_e;

function automatic string reg_name(logic [ApbAddrWidth-1:0] address);
  case (address)
    RegId: return "ID";
    RegBuild: return "BUILD";
    RegStatus: return "STATUS";
    RegControl: return "CONTROL";
    RegFillError: return "FILL_ERROR";
    RegLastAbort: return "LAST_ABORT";
    RegLastAbortLine: return "LAST_ABORT_LINE";
    RegLastAbortLineHi: return "LAST_ABORT_LINE_HI";
    12'h020: return "ABORTS_CONFLICT";
    12'h024: return "ABORTS_CAPACITY";
    12'h028: return "ABORTS_EXPLICIT";
    12'h02c: return "ABORTS_NESTING";
    12'h030: return "ABORTS_NONTX_CONFLICT";
    12'h034: return "ABORTS_INTERRUPT";
    RegCommits: return "COMMITS";
    RegLoads: return "LOADS";
    RegStores: return "STORES";
    RegDataEnables: return "DATA_ENABLES";
    RegTagEnables: return "TAG_ENABLES";
    RegGatedCycles: return "GATED_CYCLES";
    RegStoreDrops: return "STORE_DROPS";
    RegFillErrors: return "FILL_ERRORS";
    RegMshrBusy: return "MSHR_BUSY";
    RegCycles: return "CYCLES";
    default: return $sformatf("0x%03h", address);
  endcase
endfunction

function automatic logic [ApbAddrWidth-1:0] reg_at(int unsigned index);
  return ApbAddrWidth'(4 * index);
endfunction

function automatic reg_access_e reg_access(logic [ApbAddrWidth-1:0] address);
  if (address == RegControl) return AccessRw;
  if (address == RegFillError) return AccessRw1c;
  return AccessRo;
endfunction

// ABORTS_<cause>, COMMITS and everything from LOADS up
function automatic bit is_counter(logic [ApbAddrWidth-1:0] address);
  return address >= RegAborts;
endfunction

// registers that hold their reset value while no transaction has run
function automatic bit is_transactional(logic [ApbAddrWidth-1:0] address);
  return address == RegStatus || (address >= RegLastAbort && address <= RegCommits) || address == RegGatedCycles;
endfunction

function automatic logic [ApbDataWidth-1:0] build_value();
  return ApbDataWidth'(Cfg.SigEnable) | (32'($clog2(Cfg.Ways)) << 4) | (32'($clog2(Cfg.Sets)) << 8) |
         (32'($clog2(Cfg.LineBytes)) << 12) | (32'(Cfg.MshrEntries) << 16) | (32'(Cfg.MaxNesting) << 20);
endfunction

function automatic logic [ApbDataWidth-1:0] reset_value(logic [ApbAddrWidth-1:0] address);
  if (address == RegId) return IdValue;
  if (address == RegBuild) return build_value();
  return '0;
endfunction

// apb helpers, the cycle of the access phase edge is returned where it matters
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
  if (error) fail($sformatf("read of %s raised PSLVERR", reg_name(address)));
endtask

task automatic read_at(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data,
                       output longint unsigned at);
  read_register(address, data);
  at = cycle;
endtask

task automatic write_register(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] data,
                              output longint unsigned at);
  bit error;
  u_apb.write(address, data, error);
  at = cycle;
  if (error) fail($sformatf("write of %08h to %s raised PSLVERR", data, reg_name(address)));
endtask

task automatic expect_error(bit write, logic [ApbAddrWidth-1:0] address,
                            logic [ApbDataWidth-1:0] write_data = 32'hffff_ffff);
  logic [ApbDataWidth-1:0] data;
  bit error;
  if (write) u_apb.write(address, write_data, error);
  else u_apb.read(address, data, error);
  if (!error) fail($sformatf("%s of 0x%03h did not raise PSLVERR", either(write, "write", "read"), address));
  if (!write && data != '0) fail($sformatf("read of 0x%03h with PSLVERR returned %08h", address, data));
endtask

task automatic clear_counters(output longint unsigned at);
  write_register(RegControl, 32'h1, at);
endtask

task automatic read_all(output logic [ApbDataWidth-1:0] values[NumRegs], output longint unsigned at[NumRegs]);
  for (int unsigned i = 0; i < NumRegs; i++) read_at(reg_at(i), values[i], at[i]);
endtask

// CYCLES counts every cycle once, so two reads differ by exactly the cycles between them
function automatic void check_cycles_step(logic [ApbDataWidth-1:0] first, longint unsigned first_at,
                                          logic [ApbDataWidth-1:0] second, longint unsigned second_at, string when);
  if (64'(second - first) != second_at - first_at) begin
    fail($sformatf("CYCLES went from %0d to %0d over %0d cycles %s", first, second, second_at - first_at, when));
  end
endfunction

// Read in the access phase that ends at edge read_at after a clear or reset at edge since:
// the cycles in between are counted, give or take the edges at either end.
function automatic void check_cycles_since(logic [ApbDataWidth-1:0] value, longint unsigned read_at,
                                           longint unsigned since, int unsigned slack, string when);
  longint unsigned span;
  span = read_at - since;
  if (64'(value) > span || 64'(value) + 64'(slack) < span) begin
    fail($sformatf("CYCLES reads %0d %s, %0d edges after it (allowed %0d to %0d)", value, when, span,
                   span - 64'(slack), span));
  end
endfunction

// Every register at its reset value. CYCLES starts within the first edges after the synchronizer
// releases at edge 2, and the read data is registered one edge before the access phase ends.
task automatic check_reset_values(string when);
  logic [ApbDataWidth-1:0] value;
  longint unsigned at;
  for (int unsigned i = 0; i < NumRegs; i++) begin
    read_at(reg_at(i), value, at);
    if (reg_at(i) == RegCycles) check_cycles_since(value, at, edge0_cycle, 4, when);
    else if (value != reset_value(reg_at(i))) begin
      fail($sformatf("%s reads %08h %s, reset value %08h", reg_name(reg_at(i)), value, when,
                     reset_value(reg_at(i))));
    end
  end
endtask

// loads, stores, misses, a dropped store and an errored fill, so every live counter and FILL_ERROR move
task automatic register_traffic(int unsigned set);
  line_t hit;
  line_t dropped;
  hit = set_line(set, 0);
  dropped = set_line(set + 1, 0);
  for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(hit, dw), random_be());
  u_core.control(CtrlFence);
  for (int dw = 0; dw < 8; dw++) u_core.load(dw_at(hit, dw), random_be());
  u_home.forced_errors.push_back(dropped);
  u_core.store(dw_at(dropped, 3), 8'h3c);
  u_core.control(CtrlFence);
  wait_idle();
endtask

task automatic check_live_counters(string when);
  logic [ApbDataWidth-1:0] value;
  logic [ApbAddrWidth-1:0] live[$];
  live = '{RegLoads, RegStores, RegDataEnables, RegTagEnables, RegStoreDrops, RegFillErrors, RegMshrBusy};
  foreach (live[i]) begin
    read_register(live[i], value);
    if (value == 0) fail($sformatf("setup: %s is still 0 %s", reg_name(live[i]), when));
  end
  expect_read(RegFillError, 32'h1, $sformatf("FILL_ERROR %s", when));
endtask

// reset values after power-on, after traffic, and after a reset with traffic in flight
task automatic test_regs_reset_values();
  line_t pool[$];
  longint unsigned stores;
  apply_reset(4);
  wait_block_ready();
  check_reset_values("after power-on reset");

  register_traffic(20);
  check_live_counters("before the reset");
  apply_reset(3);
  wait_block_ready();
  check_reset_values("after a reset of an idle block");

  // the reset comes once the last request is accepted, with misses, fills and drains under way
  for (int set = 0; set < 4; set++) for (int tag = 0; tag < 10; tag++) pool.push_back(set_line(24 + set, tag));
  u_home.fill_error_permille = 50;
  stores = u_core.stores_accepted;
  for (int i = 0; i < 300; i++) begin
    if (chance(500)) u_core.load(dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7)), random_be());
    else begin
      u_core.store(dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7)), random_be());
      stores++;
    end
  end
  u_core.load(dw_at(set_line(30, 12), 0), 8'hff, 0, 0, stores);
  while (!u_core.all_accepted()) @(posedge clk);
  if (u_core.outstanding_count() == 0) fail("setup: no load was outstanding at the reset");
  apply_reset(2);
  u_home.fill_error_permille = 0;
  wait_block_ready();
  check_reset_values("after a reset with traffic in flight");
  wait_idle();
  finish_test();
endtask

// each access type, reserved bits, PSLVERR on unmapped, misaligned and read-only accesses
task automatic check_unchanged(logic [ApbDataWidth-1:0] snapshot[NumRegs], longint unsigned snapshot_at[NumRegs],
                               string when);
  logic [ApbDataWidth-1:0] after[NumRegs];
  longint unsigned after_at[NumRegs];
  read_all(after, after_at);
  for (int unsigned i = 0; i < NumRegs; i++) begin
    if (reg_at(i) == RegCycles) check_cycles_step(snapshot[i], snapshot_at[i], after[i], after_at[i], when);
    else if (after[i] != snapshot[i]) begin
      fail($sformatf("%s changed from %08h to %08h %s", reg_name(reg_at(i)), snapshot[i], after[i], when));
    end
  end
endtask

task automatic test_regs_access_types();
  logic [ApbDataWidth-1:0] snapshot[NumRegs];
  longint unsigned snapshot_at[NumRegs];
  logic [ApbDataWidth-1:0] value;
  longint unsigned at;
  longint unsigned clear_at;
  logic [ApbDataWidth-1:0] patterns[3];
  bit error;
  patterns = '{32'hffff_ffff, 32'h0000_0000, 32'h5a5a_a5a5};
  apply_reset(4);
  wait_block_ready();
  register_traffic(30);
  check_live_counters("after traffic");

  // reads have no side effects
  read_all(snapshot, snapshot_at);
  check_unchanged(snapshot, snapshot_at, "over a second read of every register");

  // read-only: PSLVERR and no effect
  for (int unsigned i = 0; i < NumRegs; i++) begin
    if (reg_access(reg_at(i)) != AccessRo) continue;
    foreach (patterns[p]) expect_error(1'b1, reg_at(i), patterns[p]);
  end
  check_unchanged(snapshot, snapshot_at, "after writes to the read-only registers");

  // CONTROL: only bit 0 acts, and it reads 0
  write_register(RegControl, 32'hffff_fffe, at);
  write_register(RegControl, 32'h0, at);
  expect_read(RegControl, 32'h0, "CONTROL after writes without CLEAR_COUNTERS");
  check_unchanged(snapshot, snapshot_at, "after writes of CONTROL with bit 0 clear");

  // FILL_ERROR: sticky, cleared only by writing 1 to bit 0, and not a counter
  write_register(RegFillError, 32'h0, at);
  write_register(RegFillError, 32'hffff_fffe, at);
  expect_read(RegFillError, 32'h1, "FILL_ERROR after writes with bit 0 clear");
  clear_counters(clear_at);
  for (int unsigned i = 0; i < NumRegs; i++) begin
    read_at(reg_at(i), value, at);
    if (reg_at(i) == RegCycles) check_cycles_since(value, at, clear_at, 2, "after CLEAR_COUNTERS");
    else if (is_counter(reg_at(i)) && value != 0) fail($sformatf("%s reads %0d after CLEAR_COUNTERS", reg_name(reg_at(i)), value));
  end
  expect_read(RegFillError, 32'h1, "FILL_ERROR after CLEAR_COUNTERS");
  expect_read(RegControl, 32'h0, "CONTROL after CLEAR_COUNTERS");
  write_register(RegFillError, 32'hffff_ffff, at);
  expect_read(RegFillError, 32'h0, "FILL_ERROR after writing 1");
  write_register(RegFillError, 32'h1, at);
  expect_read(RegFillError, 32'h0, "FILL_ERROR after writing 1 while clear");

  // unmapped and misaligned accesses change nothing, so FILL_ERROR and the counters must survive them
  register_traffic(34);
  check_live_counters("before the error sweep");
  read_all(snapshot, snapshot_at);
  for (int address = int'(RegLastMapped) + 4; address < 4096; address += 4) begin
    expect_error(1'b0, ApbAddrWidth'(address));
    expect_error(1'b1, ApbAddrWidth'(address));
    expect_error(1'b1, ApbAddrWidth'(address), 32'h1);
  end
  check_unchanged(snapshot, snapshot_at, "after accesses to unmapped addresses");
  for (int unsigned i = 0; i < NumRegs; i++) begin
    for (int offset = 1; offset < 4; offset++) begin
      expect_error(1'b0, reg_at(i) + ApbAddrWidth'(offset));
      expect_error(1'b1, reg_at(i) + ApbAddrWidth'(offset));
      expect_error(1'b1, reg_at(i) + ApbAddrWidth'(offset), 32'h1);
    end
  end
  check_unchanged(snapshot, snapshot_at, "after misaligned accesses");
  u_apb.read(12'h3fe, value, error);
  if (!error || value != 0) fail("a misaligned unmapped read did not raise PSLVERR with data 0");
  finish_test();
endtask

// macro enables of one step, with the expected counts from the load, drain and fill rules
logic [ApbDataWidth-1:0] data_mark;
logic [ApbDataWidth-1:0] tag_mark;

task automatic mark_enables();
  read_register(RegDataEnables, data_mark);
  read_register(RegTagEnables, tag_mark);
endtask

task automatic expect_enables(int unsigned data, int unsigned tag, string step);
  logic [ApbDataWidth-1:0] data_end;
  logic [ApbDataWidth-1:0] tag_end;
  u_core.control(CtrlFence);
  wait_idle();
  read_register(RegDataEnables, data_end);
  read_register(RegTagEnables, tag_end);
  if (data_end - data_mark != data || tag_end - tag_mark != tag) begin
    fail($sformatf("%s: DATA_ENABLES +%0d and TAG_ENABLES +%0d, expected +%0d and +%0d", step, data_end - data_mark,
                   tag_end - tag_mark, data, tag));
  end
  data_mark = data_end;
  tag_mark = tag_end;
endtask

// accepted loads and stores by edge, as seen at the core port
longint unsigned load_accepts[$];
longint unsigned store_accepts[$];

always @(posedge clk) begin
  if (rst_n && ld_req_valid && ld_req_ready) load_accepts.push_back(cycle);
  if (rst_n && st_req_valid && st_req_ready) store_accepts.push_back(cycle);
end

function automatic longint unsigned count_accepted(bit stores, longint unsigned after, longint unsigned upto);
  longint unsigned count;
  count = 0;
  if (stores) begin
    for (int i = store_accepts.size() - 1; i >= 0 && store_accepts[i] > after; i--) if (store_accepts[i] <= upto) count++;
  end else begin
    for (int i = load_accepts.size() - 1; i >= 0 && load_accepts[i] > after; i--) if (load_accepts[i] <= upto) count++;
  end
  return count;
endfunction

// a counter clear in the cycle of a counted event: the clear wins
task automatic clear_under_stream(bit stores, line_t lines[$]);
  longint unsigned clear_at;
  logic [ApbDataWidth-1:0] value;
  for (int unsigned i = 0; i < 80; i++) begin
    if (stores) u_core.store(dw_at(lines[(i / 8) % lines.size()], i % 8));
    else u_core.load(dw_at(lines[i % lines.size()], i % 8));
  end
  if (stores) wait_stores(u_core.stores_accepted + 30);
  else wait_accepts(u_core.loads_accepted + 30);
  clear_counters(clear_at);
  u_core.control(CtrlFence);
  wait_idle();
  // an access is counted at the edge after its acceptance, so the clear meets the one before it
  if (count_accepted(stores, clear_at - 2, clear_at - 1) == 0) begin
    fail($sformatf("setup: no %s accepted in the cycle before the counter clear", either(stores, "store", "load")));
  end
  read_register(stores ? RegStores : RegLoads, value);
  if (64'(value) != count_accepted(stores, clear_at - 1, cycle)) begin
    fail($sformatf("%s reads %0d after a clear one cycle after an accepted %s, expected the %0d accepted from the clear on",
                   either(stores, "STORES", "LOADS"), value, either(stores, "store", "load"),
                   count_accepted(stores, clear_at - 1, cycle)));
  end
endtask

task automatic test_regs_counters();
  line_t lines[$];
  logic [ApbDataWidth-1:0] value;
  logic [ApbDataWidth-1:0] first;
  logic [ApbDataWidth-1:0] second;
  logic [ApbDataWidth-1:0] busy_start;
  logic [ApbDataWidth-1:0] busy_end;
  logic [ApbDataWidth-1:0] cycles_start;
  logic [ApbDataWidth-1:0] cycles_end;
  longint unsigned first_at;
  longint unsigned second_at;
  longint unsigned loads;
  longint unsigned stores;
  longint unsigned errors;
  longint unsigned held;
  u_home.credit_hold_permille = 0;
  u_peer0.evict_permille = 0;
  u_peer1.evict_permille = 0;
  apply_reset(4);
  wait_block_ready();
  for (int k = 0; k < 4; k++) lines.push_back(set_line(40 + k, 0));
  foreach (lines[k]) for (int dw = 0; dw < 8; dw++) u_core.store(dw_at(lines[k], dw));
  u_core.control(CtrlFence);
  wait_idle();

  // CYCLES steps by one per cycle, also across a long idle stretch
  read_at(RegCycles, first, first_at);
  wait_cycles(1000);
  read_at(RegCycles, second, second_at);
  check_cycles_step(first, first_at, second, second_at, "over an idle stretch");
  clear_counters(first_at);
  read_at(RegCycles, value, second_at);
  check_cycles_since(value, second_at, first_at, 2, "after CLEAR_COUNTERS");

  // LOADS and STORES count accepted requests
  loads = u_core.loads_accepted;
  stores = u_core.stores_accepted;
  for (int i = 0; i < 200; i++) begin
    if (chance(500)) u_core.load(dw_at(lines[urange(0, 3)], urange(0, 7)), random_be(), urange(0, 2));
    else u_core.store(dw_at(lines[urange(0, 3)], urange(0, 7)), random_be(), urange(0, 2));
  end
  u_core.control(CtrlFence);
  wait_idle();
  expect_read(RegLoads, ApbDataWidth'(u_core.loads_accepted - loads), "LOADS");
  expect_read(RegStores, ApbDataWidth'(u_core.stores_accepted - stores), "STORES");
  clear_under_stream(1'b0, lines);
  clear_under_stream(1'b1, lines);

  // Macro enables per the load, drain and fill rules, each step from an idle block. An idle
  // block enables nothing.
  mark_enables();
  u_core.load(dw_at(lines[2], 6));
  expect_enables(1, 1, "a load hit on a row outside the row buffer");
  expect_enables(0, 0, "an idle stretch");
  for (int i = 0; i < 16; i++) u_core.load(dw_at(lines[i % 2], i % 2), 8'hff, 4);
  expect_enables(16, 16, "16 load hits alternating between the rows of two lines");
  for (int i = 0; i < 8; i++) u_core.load(dw_at(lines[1], i % 2), 8'hff, 4);
  expect_enables(0, 8, "8 load hits on the row in the row buffer");
  u_core.store(dw_at(lines[2], 2));
  u_core.store(dw_at(lines[2], 3));
  expect_enables(1, 1, "a full-row store to an M line, drained without a read");
  u_core.store(dw_at(lines[3], 4), 8'h0f);
  expect_enables(2, 1, "a partial-row store to an M line, read and written");
  u_core.store(dw_at(lines[3], 5), 8'hf0);
  expect_enables(1, 1, "a partial-row store to the row in the row buffer");
  u_core.load(dw_at(set_line(48, 0), 0));
  expect_enables(4, 4, "a load miss filled into an invalid way (tag read, fill tag read, tag write to both copies)");
  u_core.store(dw_at(set_line(49, 0), 0));
  u_core.store(dw_at(set_line(49, 0), 1));
  expect_enables(5, 5, "a full-row store miss (drain lookup, fill, drain lookup and write)");

  // FILL_ERRORS and STORE_DROPS
  errors = u_home.dut_error_fills;
  clear_counters(first_at);
  u_home.forced_errors.push_back(set_line(50, 0));
  u_home.forced_errors.push_back(set_line(51, 0));
  u_home.forced_errors.push_back(set_line(52, 0));
  u_core.load(dw_at(set_line(50, 0), 0));
  u_core.store(dw_at(set_line(51, 0), 1), 8'h01);
  u_core.store(dw_at(set_line(52, 0), 2), 8'h80);
  u_core.control(CtrlFence);
  wait_idle();
  expect_read(RegFillErrors, ApbDataWidth'(u_home.dut_error_fills - errors), "FILL_ERRORS");
  expect_read(RegStoreDrops, 32'd2, "STORE_DROPS after two stores on errored fills");
  expect_read(RegFillError, 32'h1, "FILL_ERROR after errored fills");

  // MSHR_BUSY covers at least each read from REQ to COMP_ACK, and at most eight MSHRs a cycle
  u_home.miss_latency_min = 30;
  u_home.miss_latency_max = 90;
  held = u_home.measure_held_sum;
  read_register(RegMshrBusy, busy_start);
  read_register(RegCycles, cycles_start);
  u_home.measure = 1'b1;
  for (int i = 0; i < 24; i++) u_core.load(dw_at(set_line(i, 20 + i / 8), 0));
  wait_idle();
  u_home.measure = 1'b0;
  read_register(RegMshrBusy, busy_end);
  read_register(RegCycles, cycles_end);
  if (64'(busy_end - busy_start) < u_home.measure_held_sum - held) begin
    fail($sformatf("MSHR_BUSY grew by %0d, less than the %0d cycles of reads between REQ and COMP_ACK",
                   busy_end - busy_start, u_home.measure_held_sum - held));
  end
  if (busy_end - busy_start > 8 * (cycles_end - cycles_start)) begin
    fail($sformatf("MSHR_BUSY grew by %0d in %0d cycles, more than eight MSHRs", busy_end - busy_start,
                   cycles_end - cycles_start));
  end
  read_register(RegMshrBusy, busy_start);
  wait_cycles(300);
  expect_read(RegMshrBusy, busy_start, "MSHR_BUSY over an idle stretch");

  // without transactions the gated clock stays off and no abort or commit is counted
  for (int unsigned i = 0; i < NumRegs; i++) begin
    if (is_transactional(reg_at(i))) expect_read(reg_at(i), 32'h0, reg_name(reg_at(i)));
  end
  finish_test();
endtask

// The spec gives no latency from an event to its count. A read under traffic must include every
// load and store accepted up to CountSlack edges before its access phase, every errored fill
// received up to FillSlack edges before it (a fill can wait in its buffer), and nothing after it.
// Both allowances are the testbench's own.
localparam longint unsigned CountSlack = 4;
localparam longint unsigned FillSlack = 64;

// random accesses from the APB port while the core, the peers and the home node are busy
task automatic test_regs_under_traffic();
  line_t pool[$];
  longint unsigned error_fills[$];
  longint unsigned clear_at;
  longint unsigned flag_clear_start;
  longint unsigned at;
  longint unsigned start;
  longint unsigned cycles_at;
  longint unsigned low;
  longint unsigned high;
  logic [ApbDataWidth-1:0] value;
  logic [ApbDataWidth-1:0] last[NumRegs];
  logic [ApbDataWidth-1:0] cycles_value;
  logic [ApbAddrWidth-1:0] address;
  int unsigned index;
  int unsigned ops;
  int unsigned reads;
  int unsigned clears;
  int unsigned flag_sets;
  bit error;
  bit stop;
  ops = 6000;
  void'($value$plusargs("ops=%d", ops));
  for (int set = 0; set < 3; set++) for (int tag = 0; tag < 10; tag++) pool.push_back(set_line(9 * set + 5, tag));
  u_home.credit_hold_permille = 200;
  u_home.fill_error_permille = 20;
  apply_reset(4);
  u_peer0.pool = pool;
  u_peer1.pool = pool;
  u_peer0.op_permille = 60;
  u_peer1.op_permille = 60;
  for (int unsigned i = 0; i < ops; i++) begin
    if (chance(500)) u_core.load(dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7)), random_be(), urange(0, 2));
    else if (chance(970)) u_core.store(dw_at(pool[urange(0, pool.size() - 1)], urange(0, 7)), random_be(), urange(0, 2));
    else u_core.control(CtrlFence);
  end

  // errored fills as the block receives them
  stop = 1'b0;
  fork
    while (!stop) begin
      @(posedge clk);
      if (rst_n && fill_valid && fill.error) error_fills.push_back(cycle);
    end
  join_none

  wait_block_ready();
  clear_counters(clear_at);
  flag_clear_start = 0;
  for (int unsigned i = 0; i < NumRegs; i++) last[i] = '0;
  cycles_value = '0;
  cycles_at = clear_at;
  reads = 0;
  clears = 0;
  flag_sets = 0;

  while (!u_core.all_accepted()) begin
    index = urange(0, NumRegs - 1);
    address = reg_at(index);
    if (chance(40)) begin
      clear_counters(clear_at);
      for (int unsigned i = 0; i < NumRegs; i++) if (is_counter(reg_at(i))) last[i] = '0;
      cycles_value = '0;
      cycles_at = clear_at;
      clears++;
    end else if (chance(30)) begin
      // an errored fill before the access phase may be cleared with it, or not
      flag_clear_start = cycle;
      write_register(RegFillError, 32'h1, at);
    end else if (chance(50)) begin
      if (reg_access(address) == AccessRo) expect_error(1'b1, address);
    end else if (chance(30)) begin
      expect_error(chance(500), ApbAddrWidth'(urange(int'(RegLastMapped) / 4 + 1, 1023) * 4));
    end else begin
      start = cycle;
      read_at(address, value, at);
      reads++;
      case (address)
        RegId, RegBuild: begin
          if (value != reset_value(address)) fail($sformatf("%s reads %08h under traffic", reg_name(address), value));
        end
        RegControl: if (value != 0) fail($sformatf("CONTROL reads %08h under traffic", value));
        RegFillError: begin
          low = 0;
          high = 0;
          foreach (error_fills[i]) begin
            if (error_fills[i] + FillSlack >= flag_clear_start + 3 && error_fills[i] <= at) high++;
            if (error_fills[i] > flag_clear_start + 3 && error_fills[i] + FillSlack <= at) low++;
          end
          if (value > 1) fail($sformatf("FILL_ERROR reads %08h, reserved bits set", value));
          if (value == 1 && high == 0) fail("FILL_ERROR reads 1 with no errored fill since it was cleared");
          if (value == 0 && low != 0) fail($sformatf("FILL_ERROR reads 0 after %0d errored fills since it was cleared", low));
          if (value == 1) flag_sets++;
        end
        RegCycles: begin
          if (cycles_at == clear_at) check_cycles_since(value, at, clear_at, 2, "after a clear under traffic");
          else check_cycles_step(cycles_value, cycles_at, value, at, "under traffic");
          cycles_value = value;
          cycles_at = at;
        end
        RegLoads, RegStores: begin
          // an access is counted at the edge after it, so the clear keeps the one of its own edge
          low = count_accepted(address == RegStores, clear_at - 1, at - CountSlack);
          high = count_accepted(address == RegStores, clear_at - 1, at);
          if (64'(value) < low || 64'(value) > high) begin
            fail($sformatf("%s reads %0d under traffic, expected %0d to %0d", reg_name(address), value, low, high));
          end
        end
        RegFillErrors: begin
          low = 0;
          high = 0;
          foreach (error_fills[i]) begin
            if (error_fills[i] + FillSlack > clear_at && error_fills[i] <= at) high++;
            if (error_fills[i] > clear_at && error_fills[i] + FillSlack <= at) low++;
          end
          if (64'(value) < low || 64'(value) > high) begin
            fail($sformatf("FILL_ERRORS reads %0d under traffic, expected %0d to %0d", value, low, high));
          end
        end
        RegDataEnables, RegTagEnables, RegMshrBusy: begin
          high = ((address == RegTagEnables) ? 2 : 8) * (at - clear_at);
          if (64'(value) > high) fail($sformatf("%s reads %0d, more than %0d in %0d cycles", reg_name(address), value,
                                                high, at - clear_at));
        end
        default: begin
          if (is_transactional(address) && value != 0) begin
            fail($sformatf("%s reads %08h without transactions", reg_name(address), value));
          end
        end
      endcase
      if (is_counter(address) && value < last[index]) begin
        fail($sformatf("%s went back from %0d to %0d without a clear", reg_name(address), last[index], value));
      end
      if (is_counter(address)) last[index] = value;
    end
  end
  info($sformatf("%0d register reads, %0d counter clears and %0d reads of a set FILL_ERROR under traffic", reads,
                 clears, flag_sets));
  if (reads < 200 || clears == 0) fail("setup: too few register accesses under traffic");

  // quiet: the counts are exact
  u_peer0.op_permille = 0;
  u_peer1.op_permille = 0;
  wait_idle();
  stop = 1'b1;
  read_at(RegLoads, value, at);
  if (64'(value) != count_accepted(1'b0, clear_at - 1, at)) fail($sformatf("LOADS reads %0d after the traffic, expected %0d",
                                                                            value, count_accepted(1'b0, clear_at - 1, at)));
  read_at(RegStores, value, at);
  if (64'(value) != count_accepted(1'b1, clear_at - 1, at)) fail($sformatf("STORES reads %0d after the traffic, expected %0d",
                                                                            value, count_accepted(1'b1, clear_at - 1, at)));
  low = 0;
  high = 0;
  foreach (error_fills[i]) begin
    if (error_fills[i] > clear_at) low++;
    if (error_fills[i] + FillSlack > clear_at) high++;
  end
  read_register(RegFillErrors, value);
  if (64'(value) < low || 64'(value) > high) begin
    fail($sformatf("FILL_ERRORS reads %0d after the traffic, expected %0d to %0d", value, low, high));
  end
  finish_test();
endtask

// An access that is under way when the reset comes is held and completes from edge 2 with reset
// values. The reset falls in the setup phase (phase 0), in the access phase (1), or before the
// access starts (2). The APB BFM stops at a reset, so the signals are driven here.
task automatic access_through_reset(bit write, logic [ApbAddrWidth-1:0] address, int unsigned phase,
                                    logic [ApbDataWidth-1:0] expected, bit expect_error_flag, string what);
  int unsigned waited;
  logic [ApbDataWidth-1:0] data;
  bit error;
  if (phase == 2) begin
    fork
      apply_reset(6);
    join_none
    while (rst_n) @(posedge clk);
  end else if (phase == 0) begin
    fork
      apply_reset(4);
    join_none
  end
  @(posedge clk);
  u_apb.psel_o <= 1'b1;
  u_apb.penable_o <= 1'b0;
  u_apb.pwrite_o <= write;
  u_apb.paddr_o <= address;
  u_apb.pwdata_o <= 32'h0000_0001;
  if (phase == 1) begin
    fork
      apply_reset(4);
    join_none
  end
  @(posedge clk);
  u_apb.penable_o <= 1'b1;
  waited = 0;
  forever begin
    @(posedge clk);
    if (rst_n && since_release > SyncCycles && pready) break;
    if (++waited > 40) fail($sformatf("%s: the access never completed after the reset", what));
  end
  data = prdata;
  error = pslverr;
  u_apb.psel_o <= 1'b0;
  u_apb.penable_o <= 1'b0;
  if (waited < 2) fail($sformatf("%s: setup: the access completed before the reset", what));
  if (cycle != edge0_cycle + 3) begin
    fail($sformatf("%s: the held access completed at edge %0d after reset, expected 3, the first edge with PREADY high",
                   what, cycle - edge0_cycle));
  end
  if (error != expect_error_flag) fail($sformatf("%s: PSLVERR %0d, expected %0d", what, error, expect_error_flag));
  if (!write && data != expected) fail($sformatf("%s: read %08h, expected %08h", what, data, expected));
  progress++;
endtask

task automatic test_regs_reset_mid_access();
  string what;
  apply_reset(4);
  wait_block_ready();
  for (int phase = 0; phase < 3; phase++) begin
    register_traffic(20 + 2 * phase);
    check_live_counters("before the reset");
    what = {"reset in the ", either(phase == 0, "setup phase", either(phase == 1, "access phase", "cycles before the access"))};
    access_through_reset(1'b0, RegLoads, phase, 32'h0, 1'b0, {"LOADS read, ", what});
    expect_read(RegFillError, 32'h0, "FILL_ERROR after the reset");

    register_traffic(21 + 2 * phase);
    access_through_reset(1'b0, RegId, phase, IdValue, 1'b0, {"ID read, ", what});
    access_through_reset(1'b0, RegLastMapped + 4, phase, 32'h0, 1'b1, {"unmapped read, ", what});
    access_through_reset(1'b1, RegLoads, phase, 32'h0, 1'b1, {"LOADS write, ", what});
    access_through_reset(1'b1, RegControl, phase, 32'h0, 1'b0, {"CONTROL write, ", what});
    check_reset_values({"after the accesses held by a ", what});
  end
  u_core.load(dw_at(set_line(20, 0), 0));
  wait_idle();
  finish_test();
endtask

`ADL_TEST(regs_reset_values, test_regs_reset_values())
`ADL_TEST(regs_access_types, test_regs_access_types())
`ADL_TEST(regs_counters, test_regs_counters())
`ADL_TEST(regs_under_traffic, test_regs_under_traffic())
`ADL_TEST(regs_reset_mid_access, test_regs_reset_mid_access())
