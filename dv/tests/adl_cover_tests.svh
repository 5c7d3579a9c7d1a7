// The upgrade of an S line is left open by an explicit abort, and the next transaction reads the
// S copy and commits. The errored fill of the upgrade is released at an offset from the COMMIT.
// A fill well before the COMMIT aborts the transaction. One that lands in the two commit cycles
// drops the S copy of the read-set line without an abort, because the commit has already begun.
task automatic error_commit_case(line_t x, int offset, string what, output bit committed,
                                 output bit fill_first);
  line_data_t old_value;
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
  bit missed;

  share_line(x, what);
  old_value = golden_line(x);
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
  u_core.control(CtrlAbort, 8'h45);
  wait_ctrl_done(control + 2, what);
  expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
  expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h45, what);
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
  if (u_home.reads_of(x) != reads) fail($sformatf("%s: setup: the load of the S line sent a read, so it did not hit", what));
  if (fill_of(x, start) >= 0) fail($sformatf("%s: setup: the RD_UNIQUE was filled before the load hit", what));
  if (aborts_since(start) != 0) fail($sformatf("%s: setup: an abort report before the errored fill", what));

  slot = -1;
  /*verilator unroll_disable*/
  for (int s = 0; s < $size(u_home.slots); s++) begin
    if (u_home.slots[s].valid && u_home.slots[s].agent == AgentDut && u_home.slots[s].line == x) slot = s;
  end
  if (slot < 0) fail($sformatf("%s: setup: the home node holds no RD_UNIQUE of the line", what));

  // fill released against the COMMIT
  u_home.miss_latency_min = 20;
  u_home.miss_latency_max = 60;
  if (offset < 0) begin
    u_home.slots[slot].ready_at = cycle;
    idle_cycles(-offset);
    u_core.control(CtrlCommit);
  end else begin
    u_core.control(CtrlCommit);
    idle_cycles(offset);
    u_home.slots[slot].ready_at = cycle;
  end
  fill = -1;
  waited = 0;
  while (fill < 0) begin
    fill = fill_of(x, start);
    if (fill < 0) next_cycle();
    if (++waited > 2000) fail($sformatf("%s: no fill for the RD_UNIQUE in 2000 cycles", what));
  end
  if (!seen_fills[fill].error) fail($sformatf("%s: setup: the upgrade fill carried no error", what));
  failed_at = seen_fills[fill].at;

  settle(second, control + 4, what);
  if (first_abort_since(second) >= 0) begin
    expect_aborted_commit(second, control + 3, CauseCapacity, what);
    if (seen_aborts[first_abort_since(second)].raised < failed_at) begin
      fail($sformatf("%s: the abort report rose in cycle %0d, before the errored fill in cycle %0d", what,
                     seen_aborts[first_abort_since(second)].raised, failed_at));
    end
    committed = 1'b0;
    fill_first = 1'b1;
  end else begin
    hold_abort_report(1'b0);
    settle_all();
    expect_ctrl(control + 3, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
    if (aborts_since(second) != 0) fail($sformatf("%s: an abort report after the COMMIT was answered", what));
    committed = 1'b1;
    fill_first = failed_at < seen_ctrl[control+3].answered;
  end
  if (seen_ctrl.size() > control + 3) begin
    info($sformatf("%s: errored fill in cycle %0d, COMMIT accepted in cycle %0d and answered in cycle %0d, %s", what,
                   failed_at, seen_ctrl[control+3].accepted, seen_ctrl[control+3].answered,
                   committed ? "committed" : "aborted"));
  end else begin
    info($sformatf("%s: errored fill in cycle %0d, aborted before the COMMIT was presented", what, failed_at));
  end

  // the dropped copy misses and reads the old value
  core_sees(x, old_value, what, missed);
  if (!missed) fail($sformatf("%s: the S copy still hit after the errored upgrade", what));
endtask

task automatic test_tx_error_commit_hold();
  int aborted;
  int held;
  bit committed;
  bit fill_first;
  tx_start();
  aborted = 0;
  held = 0;
  /*verilator unroll_disable*/
  for (int offset = -8; offset <= 12; offset++) begin
    error_commit_case(set_line(26, 4 + offset + 8), offset,
                      $sformatf("errored upgrade fill at offset %0d from the COMMIT", offset), committed, fill_first);
    if (!committed) aborted++;
    if (committed && fill_first) held++;
  end
  info($sformatf("errored fill against the COMMIT: %0d aborted, %0d committed with the fill ahead of the answer",
                 aborted, held));
  if (aborted == 0) fail("setup: no offset put the errored fill ahead of the commit");
  if (held == 0) fail("setup: no offset put the errored fill between the COMMIT and its answer");
  finish_test();
endtask

// A plain fill into a set of eight dirty lines races a transactional store to its victim. The
// store asks for a clean copy of the line, and a copy taken in the cycle the victim is chosen
// makes the victim engine choose again. The victim is learned in a first run, and every run
// starts from reset so that the choice repeats.
task automatic copy_race_run(line_t lines[$], line_t extra, int delay, output longint unsigned start);
  line_data_t values[$];
  apply_reset(4);
  wait_block_ready();
  make_dirty(lines, values);
  start = cycle;
  u_core.load(dw_at(extra, 0));
  idle_cycles(delay);
endtask

task automatic test_tx_copy_rechoose();
  line_t lines[$];
  line_t extra;
  line_t victim;
  longint unsigned start;
  int control;
  int written;
  int fill_first;
  int copy_first;
  string what;
  tx_start();
  fixed_latency();
  /*verilator unroll_disable*/
  for (int tag = 0; tag < 8; tag++) lines.push_back(set_line(37, tag));
  extra = set_line(37, 8);

  // learning run
  copy_race_run(lines, extra, 0, start);
  settle_all();
  written = 0;
  /*verilator unroll_disable*/
  foreach (lines[i]) begin
    if (count_reqs(lines[i], ReqWrBack, start) != 0) begin
      written++;
      victim = lines[i];
    end
  end
  if (written != 1) fail($sformatf("setup: %0d lines of the set written back for one fill", written));

  fill_first = 0;
  copy_first = 0;
  /*verilator unroll_disable*/
  for (int delay = 0; delay <= 48; delay++) begin
    what = $sformatf("store to the victim %0d cycles after the load", delay);
    copy_race_run(lines, extra, delay, start);
    control = seen_ctrl.size();
    u_core.control(CtrlBegin);
    u_core.store(dw_at(victim, 2), 8'hff);
    u_core.control(CtrlCommit);
    settle_all();
    expect_ctrl(control, CtrlBegin, StatusOk, 1, CauseNone, 8'h00, what);
    expect_ctrl(control + 1, CtrlCommit, StatusOk, 0, CauseNone, 8'h00, what);
    if (aborts_since(start) != 0) fail($sformatf("%s: the transaction aborted", what));
    written = 0;
    /*verilator unroll_disable*/
    foreach (lines[i]) if (count_reqs(lines[i], ReqWrBack, start) != 0) written++;

    // an evicted victim misses for the store, and its refill can evict one more line
    if (count_reqs(victim, ReqWrBack, start) != 0) begin
      fill_first++;
      if (written > 2) fail($sformatf("%s: %0d lines of the set written back for two fills", what, written));
    end else if (count_reqs(victim, ReqWrClean, start) != 0) begin
      copy_first++;
      if (written != 1) fail($sformatf("%s: %0d lines of the set written back for one fill", what, written));
    end else begin
      fail($sformatf("%s: the victim was neither written back nor copied", what));
    end
  end
  info($sformatf("store against the fill: victim evicted in %0d runs, copied and kept in %0d", fill_first,
                 copy_first));
  if (fill_first == 0) fail("setup: no run evicted the victim ahead of the store");
  if (copy_first == 0) fail("setup: no run copied the victim ahead of its eviction");
  finish_test();
endtask

`ADL_TEST(tx_error_commit_hold, test_tx_error_commit_hold())
`ADL_TEST(tx_copy_rechoose, test_tx_copy_rechoose())
