module tb_top
  import adl_pkg::*;
  import tb_pkg::*;
#(
  parameter int SigBuild = 0,
  parameter string Tests = ""
);

  localparam adl_cfg_t Cfg = (SigBuild != 0) ? AdlSigCfg : AdlBaseCfg;
  localparam int unsigned SyncCycles = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // core port
  logic           ld_req_valid;
  logic           ld_req_ready;
  adl_load_req_t  ld_req;
  logic           ld_rsp_valid;
  adl_load_rsp_t  ld_rsp;
  logic           st_req_valid;
  logic           st_req_ready;
  adl_store_req_t st_req;
  logic           ctrl_req_valid;
  logic           ctrl_req_ready;
  adl_ctrl_req_t  ctrl_req;
  logic           ctrl_rsp_valid;
  adl_ctrl_rsp_t  ctrl_rsp;
  logic           abort_valid;
  logic           abort_ready;
  adl_abort_t     abort_status;
  logic           irq;

  // fabric port
  logic          link_ready;
  logic          hn_link_ready;
  logic          req_valid;
  adl_fab_req_t  req;
  logic          req_credit;
  logic          fill_valid;
  adl_fab_fill_t fill;
  logic          fill_credit;
  logic          ack_valid;
  adl_fab_ack_t  ack;
  logic          ack_credit;
  logic          snp_valid;
  adl_fab_snp_t  snp;
  logic          snp_credit;
  logic          rsp_valid;
  adl_fab_rsp_t  rsp;
  logic          rsp_credit;
  logic          dat_valid;
  adl_fab_dat_t  dat;
  logic          dat_wb_credit;
  logic          dat_snp_credit;

  // apb
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  // peers
  logic        peer_req_valid[NumPeers];
  peer_req_t   peer_req[NumPeers];
  logic        peer_grant_valid[NumPeers];
  peer_grant_t peer_grant[NumPeers];
  logic        peer_snp_valid[NumPeers];
  peer_snp_t   peer_snp[NumPeers];
  logic        peer_rsp_valid[NumPeers];
  peer_rsp_t   peer_rsp[NumPeers];

  always #5 clk = ~clk;

  // models read a stable cycle number at the rising edge
  always @(negedge clk) cycle++;

  adl_l1 #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ld_req_valid_i(ld_req_valid),
    .ld_req_ready_o(ld_req_ready),
    .ld_req_i(ld_req),
    .ld_rsp_valid_o(ld_rsp_valid),
    .ld_rsp_o(ld_rsp),
    .st_req_valid_i(st_req_valid),
    .st_req_ready_o(st_req_ready),
    .st_req_i(st_req),
    .ctrl_req_valid_i(ctrl_req_valid),
    .ctrl_req_ready_o(ctrl_req_ready),
    .ctrl_req_i(ctrl_req),
    .ctrl_rsp_valid_o(ctrl_rsp_valid),
    .ctrl_rsp_o(ctrl_rsp),
    .abort_valid_o(abort_valid),
    .abort_ready_i(abort_ready),
    .abort_o(abort_status),
    .irq_i(irq),
    .link_ready_o(link_ready),
    .hn_link_ready_i(hn_link_ready),
    .req_valid_o(req_valid),
    .req_o(req),
    .req_credit_i(req_credit),
    .fill_valid_i(fill_valid),
    .fill_i(fill),
    .fill_credit_o(fill_credit),
    .ack_valid_i(ack_valid),
    .ack_i(ack),
    .ack_credit_o(ack_credit),
    .snp_valid_i(snp_valid),
    .snp_i(snp),
    .snp_credit_o(snp_credit),
    .rsp_valid_o(rsp_valid),
    .rsp_o(rsp),
    .rsp_credit_i(rsp_credit),
    .dat_valid_o(dat_valid),
    .dat_o(dat),
    .dat_wb_credit_i(dat_wb_credit),
    .dat_snp_credit_i(dat_snp_credit),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .prdata_o(prdata),
    .pready_o(pready),
    .pslverr_o(pslverr)
  );

  // checks bound into the RTL top, left out of the gate-level build because
  // its netlist has no adl_tag flops to read
`ifndef ADL_GLS
  bind adl_l1 adl_single_writer_check #(
    .Cfg(Cfg),
    .fab_req_t(fab_req_t),
    .fab_fill_t(fab_fill_t),
    .fab_ack_t(fab_ack_t),
    .fab_snp_t(fab_snp_t),
    .fab_rsp_t(fab_rsp_t),
    .fab_dat_t(fab_dat_t)
  ) u_single_writer_check (
    .clk_i(clk_i),
    .rst_ni(rst_sync_n),
    .req_valid_i(req_valid_o),
    .req_i(req_o),
    .fill_valid_i(fill_valid_i),
    .fill_i(fill_i),
    .ack_valid_i(ack_valid_i),
    .ack_i(ack_i),
    .snp_valid_i(snp_valid_i),
    .snp_i(snp_i),
    .rsp_valid_i(rsp_valid_o),
    .rsp_i(rsp_o),
    .dat_valid_i(dat_valid_o),
    .dat_i(dat_o),
    .fill_tag_wr_gnt_i(fill_tag_wr_gnt),
    .fill_tag_wr_set_i(fill_tag_wr_set),
    .fill_tag_wr_way_i(fill_tag_wr_way),
    .fill_tag_wr_tag_i(fill_tag_wr_tag),
    .fill_tag_rd_tags_i(fill_tag_rd_tags),
    .mesi_i(u_tag.mesi_q),
    .r_i(u_tag.r_q),
    .w_i(u_tag.w_q),
    .tx_active_i(tx_active),
    .victim_hold_i(victim_hold)
  );
`endif

  tb_core u_core (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ld_req_valid_o(ld_req_valid),
    .ld_req_ready_i(ld_req_ready),
    .ld_req_o(ld_req),
    .ld_rsp_valid_i(ld_rsp_valid),
    .ld_rsp_i(ld_rsp),
    .st_req_valid_o(st_req_valid),
    .st_req_ready_i(st_req_ready),
    .st_req_o(st_req),
    .ctrl_req_valid_o(ctrl_req_valid),
    .ctrl_req_ready_i(ctrl_req_ready),
    .ctrl_req_o(ctrl_req),
    .ctrl_rsp_valid_i(ctrl_rsp_valid),
    .ctrl_rsp_i(ctrl_rsp),
    .abort_valid_i(abort_valid),
    .abort_ready_o(abort_ready),
    .abort_i(abort_status),
    .irq_o(irq)
  );

  tb_home #(
    .FillDepth(Cfg.FillBufferEntries),
    .AckDepth(Cfg.WriteBackEntries),
    .SnoopDepth(Cfg.SnoopQueueEntries),
    .MshrCount(Cfg.MshrEntries),
    .WriteBackCount(Cfg.WriteBackEntries)
  ) u_home (
    .clk_i(clk),
    .rst_ni(rst_n),
    .link_ready_i(link_ready),
    .hn_link_ready_o(hn_link_ready),
    .req_valid_i(req_valid),
    .req_i(req),
    .req_credit_o(req_credit),
    .fill_valid_o(fill_valid),
    .fill_o(fill),
    .fill_credit_i(fill_credit),
    .ack_valid_o(ack_valid),
    .ack_o(ack),
    .ack_credit_i(ack_credit),
    .snp_valid_o(snp_valid),
    .snp_o(snp),
    .snp_credit_i(snp_credit),
    .rsp_valid_i(rsp_valid),
    .rsp_i(rsp),
    .rsp_credit_o(rsp_credit),
    .dat_valid_i(dat_valid),
    .dat_i(dat),
    .dat_wb_credit_o(dat_wb_credit),
    .dat_snp_credit_o(dat_snp_credit),
    .peer_req_valid_i(peer_req_valid),
    .peer_req_i(peer_req),
    .peer_grant_valid_o(peer_grant_valid),
    .peer_grant_o(peer_grant),
    .peer_snp_valid_o(peer_snp_valid),
    .peer_snp_o(peer_snp),
    .peer_rsp_valid_i(peer_rsp_valid),
    .peer_rsp_i(peer_rsp)
  );

  tb_peer #(
    .Agent(1)
  ) u_peer0 (
    .clk_i(clk),
    .rst_ni(rst_n),
    .req_valid_o(peer_req_valid[0]),
    .req_o(peer_req[0]),
    .grant_valid_i(peer_grant_valid[0]),
    .grant_i(peer_grant[0]),
    .snp_valid_i(peer_snp_valid[0]),
    .snp_i(peer_snp[0]),
    .rsp_valid_o(peer_rsp_valid[0]),
    .rsp_o(peer_rsp[0])
  );

  tb_peer #(
    .Agent(2)
  ) u_peer1 (
    .clk_i(clk),
    .rst_ni(rst_n),
    .req_valid_o(peer_req_valid[1]),
    .req_o(peer_req[1]),
    .grant_valid_i(peer_grant_valid[1]),
    .grant_i(peer_grant[1]),
    .snp_valid_i(peer_snp_valid[1]),
    .snp_i(peer_snp[1]),
    .rsp_valid_o(peer_rsp_valid[1]),
    .rsp_o(peer_rsp[1])
  );

  tb_apb u_apb (
    .clk_i(clk),
    .rst_ni(rst_n),
    .psel_o(psel),
    .penable_o(penable),
    .pwrite_o(pwrite),
    .paddr_o(paddr),
    .pwdata_o(pwdata),
    .prdata_i(prdata),
    .pready_i(pready),
    .pslverr_i(pslverr)
  );

  // reset and synchronizer window: nothing is ready and the link is down until edge 2
  int unsigned since_release = 0;
  longint unsigned edge0_cycle = 0;

  // From random initial state a flop behind the internal reset sees no falling edge at power-on and
  // keeps its value up to the first clock edge, so that edge is not checked.
  bit powered = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && !powered) begin
      powered = 1'b1;
    end else if (!rst_n) begin
      since_release = 0;
      if (ld_req_ready || st_req_ready || ctrl_req_ready || pready) begin
        fail($sformatf("a ready is high during reset (load %0d store %0d control %0d APB %0d)", ld_req_ready,
                       st_req_ready, ctrl_req_ready, pready));
      end
      if (ld_rsp_valid || ctrl_rsp_valid || abort_valid) fail("a core response is valid during reset");
      if (link_ready) fail("link_ready_o high during reset");
      if (req_valid || rsp_valid || dat_valid) fail("fabric message during reset");
      if (fill_credit || ack_credit || snp_credit) fail("credit returned during reset");
    end else if (since_release <= SyncCycles) begin
      if (since_release == 0) edge0_cycle = cycle;
      if (ld_req_ready || st_req_ready || ctrl_req_ready || pready) begin
        fail($sformatf("a ready is high before edge %0d after reset (load %0d store %0d control %0d APB %0d)",
                       SyncCycles, ld_req_ready, st_req_ready, ctrl_req_ready, pready));
      end
      if (link_ready) fail($sformatf("link_ready_o high before edge %0d after reset", SyncCycles));
      since_release++;
    end
  end

  // watchdog on the core and the peers, the home node checks its own transactions
  int unsigned watchdog_limit = 5000;
  longint unsigned last_progress = 0;
  int unsigned stall = 0;

  function automatic bit agents_busy();
    return !u_core.idle() || !u_peer0.idle() || !u_peer1.idle();
  endfunction

  always @(posedge clk) begin
    if (!agents_busy() || progress != last_progress) stall = 0;
    else stall++;
    last_progress = progress;
    if (stall > watchdog_limit) begin
      u_home.dump();
      u_core.dump();
      fail($sformatf({"watchdog: no progress for %0d cycles (core: loads outstanding %0d queued %0d presented %0d,",
                      " stores queued %0d presented %0d, control presented %0d waiting %0d; peers idle %0d %0d;",
                      " home transactions %0d)"},
                     watchdog_limit, u_core.outstanding_count(), u_core.load_queue.size(), u_core.load_presented,
                     u_core.store_queue.size(), u_core.store_presented, u_core.ctrl_presented,
                     u_core.ctrl_waiting, u_peer0.idle(), u_peer1.idle(), u_home.active_count()));
    end
  end

  // reset of the block, the home node and the peers together
  task automatic apply_reset(int unsigned cycles);
    line_t line;
    line_data_t line_data;
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    info($sformatf("reset asserted for %0d cycles", cycles));

    // peer data already on its way to the home node lands there, then the peers drop their lines
    if (u_peer0.rsp_valid_o && u_peer0.rsp_o.has_data) u_home.l2_put(u_peer0.rsp_o.line, u_peer0.rsp_o.data);
    if (u_peer1.rsp_valid_o && u_peer1.rsp_o.has_data) u_home.l2_put(u_peer1.rsp_o.line, u_peer1.rsp_o.data);
    if (u_peer0.req_valid_o && u_peer0.req_o.op == PeerWrBack) u_home.l2_put(u_peer0.req_o.line, u_peer0.req_o.data);
    if (u_peer1.req_valid_o && u_peer1.req_o.op == PeerWrBack) u_home.l2_put(u_peer1.req_o.line, u_peer1.req_o.data);
    while (u_peer0.pop_dirty(line, line_data)) u_home.l2_put(line, line_data);
    while (u_peer1.pop_dirty(line, line_data)) u_home.l2_put(line, line_data);
    u_peer0.reset_state();
    u_peer1.reset_state();
    u_home.reset_state();
    tb_model_pkg::model_reset();
    u_core.reset_state();
    repeat (cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // a home node that never goes idle while the agents are is caught here, not by the watchdog
  task automatic wait_idle();
    longint unsigned seen;
    int unsigned quiet;
    seen = progress;
    quiet = 0;
    do begin
      @(posedge clk);
      if (progress != seen) quiet = 0;
      else quiet++;
      seen = progress;
      if (quiet > watchdog_limit) begin
        u_home.dump();
        fail($sformatf("waited %0d cycles without progress for the home node to go idle (write-backs open %0d)",
                       watchdog_limit, u_home.write_backs_unacked()));
      end
    end while (agents_busy() || !u_home.idle());
  endtask

  // every DUT-stored line is probed so its data must leave the core and match the model
  task automatic finish_test();
    string first;
    int count;
    u_peer0.op_permille = 0;
    u_peer1.op_permille = 0;
    u_home.probe_permille = 0;
    u_core.irq_permille = 0;
    u_core.irq_pulse_permille = 0;
    wait_idle();
    u_core.control(CtrlFence);
    wait_idle();
    foreach (tb_model_pkg::store_lines[l]) u_home.probe_directory(l);
    wait_idle();
    count = tb_model_pkg::certain_pending(first);
    if (count != 0) fail($sformatf("%0d stored bytes never became visible, first %s", count, first));
    if (tb_model_pkg::outstanding_loads() != 0) fail("loads left without a response");
    u_peer0.check_copies();
    u_peer1.check_copies();
    info($sformatf("loads checked %0d (errors %0d), stores %0d, lines seen leaving %0d, peer ops %0d",
                   tb_model_pkg::loads_checked, tb_model_pkg::load_errors, u_core.stores_accepted,
                   tb_model_pkg::lines_observed, u_peer0.loads_done + u_peer0.stores_done +
                   u_peer1.loads_done + u_peer1.stores_done));
    info($sformatf("home node: reads %0d fills %0d (errors %0d) snoops %0d snoop data %0d write-backs %0d",
                   u_home.dut_reads, u_home.dut_fills, u_home.dut_error_fills, u_home.dut_snoops,
                   u_home.dut_snoop_data, u_home.dut_write_backs));
    if (tb_model_pkg::tx_begun != 0) begin
      u_core.summary();
      info($sformatf("home node: lines of aborted transactions checked in the L2 %0d, probed %0d",
                     u_home.abort_lines_checked, u_home.abort_lines_probed));
      if (tb_model_pkg::tx_state != CoreIdle) info($sformatf("transaction %0d still open at the end", tb_model_pkg::tx_id));
    end
    if (judge_targets()) begin
      verdict_printed = 1'b1;
      $display("TEST PASSED: %s", test_name);
    end
    $finish;
  endtask

  // targets
  string targets_measured[$];
  string targets_missed[$];

  // the names in +targets=a,b, none without the plusarg
  function automatic bit named_targets(output string names[$]);
    string list;
    int start;
    names.delete();
    if (!$value$plusargs("targets=%s", list)) return 1'b0;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        names.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit listed(string name, string names[$]);
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  // Without +targets a run judges every figure it measures. With it, the other figures are
  // printed and not judged, so that a test with a met and a missed target can be listed twice.
  function automatic void measure(string name, real value, real target, bit higher_is_better);
    string names[$];
    bit met;
    string verdict;
    met = higher_is_better ? value >= target : value <= target;
    verdict = met ? "met" : "missed";
    if (named_targets(names) && !listed(name, names)) begin
      $display("MEASURE %s %0.4f target %0.4f %s, not judged in this run", name, value, target, verdict);
      return;
    end
    $display("MEASURE %s %0.4f target %0.4f %s", name, value, target, verdict);
    targets_measured.push_back(name);
    if (!met) targets_missed.push_back(name);
  endfunction

  // A name in +targets that was never measured fails the run as well, so a misspelt name cannot
  // leave its target unjudged. A missed target fails the test through $finish rather than
  // $fatal, because the run has passed every check and its coverage data is still wanted.
  function automatic bit judge_targets();
    string names[$];
    string missed;
    void'(named_targets(names));
    foreach (names[i]) begin
      if (!listed(names[i], targets_measured)) begin
        fail($sformatf("target %s named in +targets was not measured", names[i]));
      end
    end
    if (targets_missed.size() == 0) return 1'b1;
    missed = targets_missed[0];
    for (int i = 1; i < targets_missed.size(); i++) missed = {missed, " ", targets_missed[i]};
    verdict_printed = 1'b1;
    $display("TEST FAILED: %s: target missed: %s", test_name, missed);
    return 1'b0;
  endfunction

  // Every test is an initial block of its own, registered with ADL_TEST and started when its
  // name matches +test. Verilator inlines every task a process calls, so one dispatching process
  // would compile into a single function too large for the C++ compiler to optimize.
  bit test_go = 1'b0;
  bit test_claimed = 1'b0;

  // tests compiled in, all when the list is empty
  function automatic bit compiled_in(string name);
    int start;
    if (Tests == "") return 1'b1;
    start = 0;
    for (int i = 0; i <= Tests.len(); i++) begin
      if (i == Tests.len() || Tests[i] == " ") begin
        if (Tests.substr(start, i - 1) == name) return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  `define ADL_TEST(name, call) \
    if (compiled_in(`"name`")) begin : name``_test \
      initial begin \
        wait (test_go); \
        if (claim_test(`"name`")) call; \
      end \
    end

  function automatic bit claim_test(string name);
    if (test_name != name) return 1'b0;
    test_claimed = 1'b1;
    return 1'b1;
  endfunction

  task automatic run_test();
    test_go = 1'b1;
    #1;
    if (!test_claimed) fail($sformatf("unknown test %s", test_name));
  endtask

  `include "adl_tx_tests.svh"
  `include "adl_reg_tests.svh"
  `include "adl_tests.svh"
  `include "adl_plan_tests.svh"
  `include "adl_cover_tests.svh"
  `include "adl_drain_tests.svh"
  `include "adl_race_tests.svh"
  `include "adl_evict_tests.svh"

  initial begin
    longint unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    rng_seed(seed);
    tb_model_pkg::sig_build = SigBuild != 0;

    // power-on reset as a falling edge, so flops with asynchronous reset leave their random state
    #1;
    rst_n = 1'b0;
    info($sformatf("test %s seed %0d build %s", test_name, seed, (SigBuild != 0) ? "sig" : "base"));
    run_test();
  end

endmodule
