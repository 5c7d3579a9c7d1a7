// plain load against the snoop of its line
task automatic test_snoop_vs_load_hit();
  line_t x;
  line_data_t values[$];
  line_data_t after;
  longint unsigned start;
  longint c0_vs_s0;
  int unsigned reads;
  int load;
  int snoop;
  int point;
  bit refetched;
  logic [63:0] old_dw;
  logic [63:0] new_dw;
  int hits[2][2];
  int refetches[2][2];
  bit c1_in_s2[2][2];
  bit c0_in_s2[2][2];
  string sweep[2][2];
  string what;
  string place;
  string sign;
  string outcome;
  tx_start();
  point = 0;
  /*verilator unroll_disable*/
  for (int inval = 0; inval < 2; inval++) begin
    /*verilator unroll_disable*/
    for (int dirty = 0; dirty < 2; dirty++) begin
      hits[inval][dirty] = 0;
      refetches[inval][dirty] = 0;
      c1_in_s2[inval][dirty] = 1'b0;
      c0_in_s2[inval][dirty] = 1'b0;
      sweep[inval][dirty] = (inval != 0) ? "SNP_INVAL" : "SNP_SHARED";
      sweep[inval][dirty] = {sweep[inval][dirty], (dirty != 0) ? " on an M line" : " on an E line"};
      /*verilator unroll_disable*/
      for (int offset = -6; offset <= 8; offset++) begin
        x = set_line(20 + point % 16, 1 + point / 16);
        point++;
        what = $sformatf("%s, load %0d cycles after the snoop", sweep[inval][dirty], offset);
        if (dirty != 0) make_dirty('{x}, values);
        else make_exclusive('{x}, values);
        if (u_home.holder(x, AgentDut) != HoldOwned) fail($sformatf("%s: setup: the core does not own the line", what));
        old_dw = values[0][64+:64];

        // snoop and load at set cycles
        start = cycle;
        reads = u_home.reads_of(x);
        u_home.hold_snoops = 1'b1;
        if (inval != 0) u_peer1.store(dw_at(x, 1));
        else u_peer1.load(dw_at(x, 1));
        wait_snoop_queued(x, what);
        next_cycle();
        if (offset < 0) begin
          u_core.load(dw_at(x, 1));
          idle_cycles(-offset);
          fire_snoops();
        end else begin
          fire_snoops();
          idle_cycles(offset);
          u_core.load(dw_at(x, 1));
        end
        settle_all();

        load = latest_load(dw_at(x, 1));
        snoop = snoop_since(x, start);
        if (load < 0 || snoop < 0) fail($sformatf("%s: setup: the load or the snoop was not seen", what));
        if (seen_snoops[snoop].op != ((inval != 0) ? SnpInval : SnpShared)) begin
          fail($sformatf("%s: setup: the home node sent %s", what, seen_snoops[snoop].op.name()));
        end
        after = golden_line(x);
        new_dw = after[64+:64];
        refetched = u_home.reads_of(x) != reads;
        c0_vs_s0 = longint'(u_core.load_log[load].accepted) - longint'(seen_snoops[snoop].at);
        if (u_core.load_log[load].error) fail($sformatf("%s: the load was answered with error", what));

        // hit before the snoop, refetch after the peer's write
        if (refetched && u_core.load_log[load].data != new_dw) begin
          fail($sformatf("%s: the load was fetched again but returned %h, not %h", what, u_core.load_log[load].data,
                         new_dw));
        end
        if (!refetched && u_core.load_log[load].data != old_dw) begin
          fail($sformatf("%s: the load hit but returned %h, not %h", what, u_core.load_log[load].data, old_dw));
        end
        if (inval != 0 && !refetched && u_core.load_log[load].accepted >= seen_snoops[snoop].answered_at) begin
          fail($sformatf("%s: a load accepted after the SNP_RSP gave up the line still hit", what));
        end

        // C1 follows C0 by one cycle and S2 follows the snoop's acceptance by two
        if (inval != 0 && !refetched && c0_vs_s0 >= 1) begin
          fail($sformatf("%s: the load reached C1 in or after the S2 cycle of the snoop (C0 at S0+%0d) and still hit",
                         what, c0_vs_s0));
        end
        place = "";
        if (c0_vs_s0 == 1) begin
          c1_in_s2[inval][dirty] = 1'b1;
          place = ", C1 in S2";
        end
        if (c0_vs_s0 == 2) begin
          c0_in_s2[inval][dirty] = 1'b1;
          place = ", C0 in S2";
        end
        sign = (c0_vs_s0 < 0) ? "" : "+";
        outcome = refetched ? "fetched again" : "hit";
        if (refetched) refetches[inval][dirty]++;
        else hits[inval][dirty]++;
        info($sformatf("%s: C0 at S0%s%0d%s, %s", what, sign, c0_vs_s0, place, outcome));
      end
    end
  end

  /*verilator unroll_disable*/
  for (int inval = 0; inval < 2; inval++) begin
    /*verilator unroll_disable*/
    for (int dirty = 0; dirty < 2; dirty++) begin
      info($sformatf("%s: %0d loads served as hits, %0d fetched again", sweep[inval][dirty], hits[inval][dirty],
                     refetches[inval][dirty]));
    end
  end
  /*verilator unroll_disable*/
  for (int inval = 0; inval < 2; inval++) begin
    /*verilator unroll_disable*/
    for (int dirty = 0; dirty < 2; dirty++) begin
      if (!c1_in_s2[inval][dirty] || !c0_in_s2[inval][dirty]) begin
        fail($sformatf("%s: scenario not reached: no load in %s while the snoop was in S2", sweep[inval][dirty],
                       c1_in_s2[inval][dirty] ? "C0" : "C1"));
      end
      if (inval != 0 && (hits[inval][dirty] == 0 || refetches[inval][dirty] == 0)) begin
        fail($sformatf("%s: the sweep did not reach both outcomes", sweep[inval][dirty]));
      end
    end
  end
  finish_test();
endtask

// Counterexample case 1, second run. Store B still waits for the WB_ACK when the peer's
// request is served, so B is looked for in a later fill of the other peer.
task automatic test_protocol_clean_copy_order();
  line_t x;
  line_data_t dirty_values[$];
  line_data_t expected;
  line_data_t copy;
  longint unsigned start;
  longint unsigned late;
  longint unsigned stores;
  int control;
  int first;
  int snoop;
  int waited;
  int unsigned uniques;
  bit held;
  bit missed;
  logic [63:0] store_b;
  string plan[$];
  string taken;
  string carried;
  string what;
  tx_start();
  plan = '{"TakeSnoopData", "TakeWriteBack", "TakeSnoopResponse"};
  /*verilator unroll_disable*/
  for (int variant = 0; variant < 2; variant++) begin
    what = (variant == 0) ? "peer RD_UNIQUE" : "peer RD_SHARED";
    x = set_line(50 + variant, 0);
    make_dirty('{x}, dirty_values);
    start = cycle;
    control = seen_ctrl.size();
    late = u_home.late_write_backs;
    u_home.arm_order(x, plan);

    // clean copy for the transactional store, then the abort
    u_core.control(CtrlBegin);
    u_core.store(dw_at(x, 0));
    wait_req(x, ReqWrClean, start, what);
    idle_cycles(30);
    if (ack_seen(x, start)) fail($sformatf("%s: setup: WB_ACK before the home node took the clean copy", what));
    u_core.control(CtrlAbort, 8'h61 + 8'(variant));
    wait_ctrl_done(control + 2, what);
    expect_ctrl(control + 1, CtrlAbort, StatusAborted, 0, CauseExplicit, 8'h61 + 8'(variant), what);

    // plain store B, held behind the WB_ACK
    first = u_core.store_log.size();
    stores = u_core.stores_accepted;
    u_core.store(dw_at(x, 1), 8'h0f);
    wait_stores(stores + 1);
    store_b = u_core.store_log[first].data;
    idle_cycles(20);
    uniques = u_home.unique_reads_of(x);

    if (variant == 0) u_peer0.store(dw_at(x, 5), 8'hf0);
    else u_peer0.load(dw_at(x, 5));
    wait_snoop_answered(x, start, what);
    snoop = snoop_since(x, start);
    if (!seen_snoops[snoop].data || seen_snoops[snoop].state != ((variant == 0) ? MesiI : MesiS)) begin
      fail($sformatf("%s: answered %s with data %0d, expected %s with data", what, seen_snoops[snoop].state.name(),
                     seen_snoops[snoop].data, (variant == 0) ? "I" : "S"));
    end
    waited = 0;
    while (u_home.order_plan.size() != 0) begin
      next_cycle();
      if (++waited > 1000) fail($sformatf("%s: the home node never received %s", what, u_home.order_plan[0].name()));
    end
    taken = "";
    foreach (u_home.order_taken[i]) taken = {taken, " ", u_home.order_taken[i].name()};
    info($sformatf("%s: home node took%s", what, taken));
    if (u_home.order_taken.size() != plan.size()) fail($sformatf("%s: setup: the home node took%s", what, taken));
    foreach (plan[i]) begin
      if (u_home.order_taken[i].name() != plan[i]) fail($sformatf("%s: setup: the home node took%s", what, taken));
    end
    if (u_home.late_write_backs != late) begin
      fail($sformatf("%s: setup: the clean copy was dropped, so the core was no longer listed as owner", what));
    end

    u_core.control(CtrlFence);
    settle_all();
    expect_ctrl(seen_ctrl.size() - 1, CtrlFence, StatusOk, 0, CauseNone, 8'h00, what);
    if (u_home.unique_reads_of(x) != uniques + 1) begin
      fail($sformatf("%s: store B sent %0d RD_UNIQUE after the snoop, expected one", what,
                     u_home.unique_reads_of(x) - uniques));
    end
    copy = peer_copy(0, x, held);
    if (copy[64+:32] == dirty_values[0][64+:32]) carried = "the line before B";
    else if (copy[64+:32] == store_b[31:0]) carried = "B";
    else carried = "neither the line before B nor B";
    info($sformatf("%s: the peer's fill carried %s in the bytes of store B", what, carried));

    // later fill and core load
    expected = golden_line(x);
    peer_sees(1, x, expected, what);
    copy = peer_copy(1, x, held);
    if (copy[64+:32] != store_b[31:0]) begin
      fail($sformatf("%s: the later fill of peer 2 returned %h for store B %h", what, copy[64+:32], store_b[31:0]));
    end
    core_sees(x, expected, what, missed);
  end
  finish_test();
endtask

`ADL_TEST(snoop_vs_load_hit, test_snoop_vs_load_hit())
`ADL_TEST(protocol_clean_copy_order, test_protocol_clean_copy_order())
