module tb_snoop;
  import adl_pkg::*;

  parameter bit SigBuild = 1'b0;
  parameter int unsigned Cycles = 40000;
  // a wrapping testbench runs this one and reports the result itself
  parameter bit Standalone = 1'b1;

  localparam adl_cfg_t Cfg = SigBuild ? AdlSigCfg : AdlBaseCfg;
  localparam int MshrIdW = $clog2(Cfg.MshrEntries);
  localparam int WbIdW = $clog2(Cfg.WriteBackEntries);
  localparam int WbEntries = Cfg.WriteBackEntries;
  localparam int Depth = Cfg.SnoopQueueEntries;
  localparam int NumIds = 2 ** SnoopIdWidth;
  localparam int RspBound = 8;
  localparam int RspNormal = 3;

  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [LineBits-1:0] line_data_t;

  // clock and reset
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic                                                  link_up;
  logic                                                  snp_valid;
  adl_fab_snp_t                                          snp;
  logic                                                  snp_credit;
  logic                                                  rsp_valid;
  adl_fab_rsp_t                                          rsp;
  logic                                                  rsp_credit;
  adl_line_state_t [           NumSets-1:0][NumWays-1:0] line_state;
  logic            [          SetWidth-1:0]              snp_state_set;
  adl_line_state_t [           NumWays-1:0]              snp_state;
  logic                                                  snp_tag_req;
  logic            [          SetWidth-1:0]              snp_tag_set;
  line_t                                                 snp_tag_line;
  logic            [           NumWays-1:0]              snp_tag_hit_way;
  logic                                                  snp_update_valid;
  logic            [          SetWidth-1:0]              snp_update_set;
  logic            [          WayWidth-1:0]              snp_update_way;
  adl_mesi_e                                             snp_update_state;
  logic                                                  tag_starved;
  logic                                                  snp_data_req;
  logic            [          WayWidth-1:0]              snp_data_way;
  logic            [DataMacroAddrWidth-1:0]              snp_data_row;
  logic            [           RowBits-1:0]              snp_data_rdata;
  logic            [           NumWays-1:0]              snp_resv_ways;
  logic            [           NumWays-1:0]              fill_resv_ways;
  logic                                                  dr_d1_valid;
  line_t                                                 dr_d1_line;
  logic                                                  dr_d1_tx;
  logic                                                  dr_d2_valid;
  line_t                                                 dr_d2_line;
  logic                                                  dr_d2_tx;
  logic                                                  ld_c1_tx_valid;
  line_t                                                 ld_c1_line;
  logic                                                  ld_c2_tx_valid;
  line_t                                                 ld_c2_line;
  logic                                                  snp_s2_valid;
  logic            [          SetWidth-1:0]              snp_s2_set;
  logic            [          WayWidth-1:0]              snp_s2_way;
  logic                                                  snp_s2_inval;
  logic                                                  snp_miss_valid;
  line_t                                                 snp_miss_line;
  logic                                                  snp_wb_hit;
  logic            [             WbIdW-1:0]              snp_wb_id;
  logic                                                  snp_mshr_hit;
  logic            [             WbIdW-1:0]              snp_wb_rd_id;
  line_data_t                                            snp_wb_rd_data;
  logic                                                  snp_wb_rd_ready;
  logic            [         WbEntries-1:0]              snp_wb_hold;
  logic                                                  snp_dat_valid;
  adl_fab_dat_t                                          snp_dat;
  logic                                                  snp_dat_ready;
  logic                                                  comp_ack_valid;
  logic            [           MshrIdW-1:0]              comp_ack_id;
  logic                                                  comp_ack_ready;
  logic            [          SetWidth-1:0]              victim_set;
  logic            [           NumWays-1:0]              victim_busy_ways;
  logic                                                  victim_busy_any;
  logic                                                  sig_hit;
  logic                                                  tx_commit;
  logic                                                  tx_gang_clear;
  logic                                                  conflict_valid;
  adl_cause_e                                            conflict_cause;
  line_t                                                 conflict_line;
  logic                                                  conflict_pending;

  // the block reads the tag of a snoop from the port, as adl_l1 does
  assign snp_tag_req = snp_valid;
  assign snp_tag_set = line_set(snp.addr);

  adl_snoop #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_up_i         (link_up),
      .snp_valid_i       (snp_valid),
      .snp_i             (snp),
      .snp_credit_o      (snp_credit),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .rsp_credit_i      (rsp_credit),
      .snp_state_set_o   (snp_state_set),
      .snp_state_i       (snp_state),
      .snp_tag_line_o    (snp_tag_line),
      .snp_tag_hit_way_i (snp_tag_hit_way),
      .snp_update_valid_o(snp_update_valid),
      .snp_update_set_o  (snp_update_set),
      .snp_update_way_o  (snp_update_way),
      .snp_update_state_o(snp_update_state),
      .tag_starved_i     (tag_starved),
      .snp_data_req_o    (snp_data_req),
      .snp_data_way_o    (snp_data_way),
      .snp_data_row_o    (snp_data_row),
      .snp_data_rdata_i  (snp_data_rdata),
      .snp_resv_ways_o   (snp_resv_ways),
      .fill_resv_ways_i  (fill_resv_ways),
      .dr_d1_valid_i     (dr_d1_valid),
      .dr_d1_line_i      (dr_d1_line),
      .dr_d1_tx_i        (dr_d1_tx),
      .dr_q_valid_i      ({3'b000, dr_d2_valid}),
      .dr_q_line_i       ({{3 * LineAddrWidth{1'b0}}, dr_d2_line}),
      .dr_q_tx_i         ({3'b000, dr_d2_tx}),
      .ld_c1_tx_valid_i  (ld_c1_tx_valid),
      .ld_c1_line_i      (ld_c1_line),
      .ld_c2_tx_valid_i  (ld_c2_tx_valid),
      .ld_c2_line_i      (ld_c2_line),
      .snp_s2_valid_o    (snp_s2_valid),
      .snp_s2_set_o      (snp_s2_set),
      .snp_s2_way_o      (snp_s2_way),
      .snp_s2_inval_o    (snp_s2_inval),
      .snp_miss_valid_o  (snp_miss_valid),
      .snp_miss_line_o   (snp_miss_line),
      .snp_wb_hit_i      (snp_wb_hit),
      .snp_wb_id_i       (snp_wb_id),
      .snp_mshr_hit_i    (snp_mshr_hit),
      .snp_wb_rd_id_o    (snp_wb_rd_id),
      .snp_wb_rd_data_i  (snp_wb_rd_data),
      .snp_wb_rd_ready_i (snp_wb_rd_ready),
      .snp_wb_hold_o     (snp_wb_hold),
      .snp_dat_valid_o   (snp_dat_valid),
      .snp_dat_o         (snp_dat),
      .snp_dat_ready_i   (snp_dat_ready),
      .comp_ack_valid_i  (comp_ack_valid),
      .comp_ack_id_i     (comp_ack_id),
      .comp_ack_ready_o  (comp_ack_ready),
      .victim_set_i      (victim_set),
      .victim_busy_ways_o(victim_busy_ways),
      .victim_busy_any_o (victim_busy_any),
      .sig_hit_i         (sig_hit),
      .tx_commit_i       (tx_commit),
      .tx_gang_clear_i   (tx_gang_clear),
      .conflict_valid_o  (conflict_valid),
      .conflict_cause_o  (conflict_cause),
      .conflict_line_o   (conflict_line),
      .conflict_pending_o(conflict_pending)
  );

  // test knobs, changed by the phases below
  int snoop_rate = 50;
  int rsp_credit_rate = 100;
  int dat_ready_rate = 100;
  int starve_rate = 0;
  int comp_ack_rate = 0;
  int drain_rate = 20;
  int fill_rate = 20;
  int victim_rate = 10;
  int resv_rate = 10;
  int evict_rate = 3;
  int resv_snoop_rate = 40;
  int evict_snoop_rate = 10;
  int clean_rate = 5;
  int tx_rate = 0;
  int d1_rate = 30;
  int d2_snoop_rate = 40;
  int wb_snoop_rate = 25;
  int free_rate = 50;
  line_t forced_line[$];
  adl_snp_op_e forced_op[$];
  bit issue_on = 1'b0;
  bit burst_mode = 1'b0;
  bit directed_on = 1'b0;

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "TEST FAILED: tb_snoop, too many errors");
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // tag and data model (tag copy 1, state flops, data macros)
  logic [TagWidth-1:0] tag_q   [NumSets] [              NumWays];
  logic [ RowBits-1:0] data_q  [NumWays] [2**DataMacroAddrWidth];
  logic [TagWidth-1:0] row_q   [NumWays];
  logic [ RowBits-1:0] rdata_q;
  int                  cooldown[NumSets] [              NumWays];

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      snp_tag_hit_way[w] = row_q[w] == line_tag(snp_tag_line) &&
          line_state[line_set(snp_tag_line)][w].mesi != MesiI;
    end
  end

  assign snp_data_rdata = rdata_q;
  assign snp_state = line_state[snp_state_set];

  // Pipe model: a queued drain, shown in slot 0 and cancelled by s2 and by a state change.
  // It writes at the end of its cycle unless the fill engine holds its way, and then stays
  // queued.
  logic                   d2_intent;
  logic [   SetWidth-1:0] d2_set;
  logic [   WayWidth-1:0] d2_way;
  logic [RowSelWidth-1:0] d2_row;
  logic [    RowBits-1:0] d2_data;
  logic                   d2_tx_intent;

  // a transactional drain writes an E line or a line of the write set, never a plain M line
  assign dr_d2_line = {tag_q[d2_set][d2_way], d2_set};
  assign dr_d2_valid = d2_intent && line_state[d2_set][d2_way].mesi inside {MesiE, MesiM} &&
                       !(snp_s2_valid && snp_s2_set == d2_set && snp_s2_way == d2_way);
  assign dr_d2_tx = d2_tx_intent &&
                    !(line_state[d2_set][d2_way].mesi == MesiM && !line_state[d2_set][d2_way].w);

  // Fill engine model. It takes at most one way a cycle. A victim's way is held in its
  // judging cycle and in its invalidation cycle, in which the first row of a clean victim's
  // new line is written. An S victim has no judging cycle. In other cycles a way is taken
  // at random, standing for fill writes and copy reads that leave the modelled lines alone.
  typedef enum int {
    EvictIdle,
    EvictJudge,
    EvictInval
  } evict_phase_e;

  evict_phase_e        evict_phase;
  logic [SetWidth-1:0] evict_set;
  logic [WayWidth-1:0] evict_way;
  bit                  evict_dirty;

  // write-back buffer model
  logic       wb_valid   [WbEntries];
  line_t      wb_line    [WbEntries];
  logic       wb_acked   [WbEntries];
  int         wb_ready_at[WbEntries];
  int         wb_ack_at  [WbEntries];
  line_data_t wb_data    [WbEntries];

  always_comb begin
    snp_wb_hit = 1'b0;
    snp_wb_id  = '0;
    for (int e = 0; e < WbEntries; e++) begin
      if (wb_valid[e] && !wb_acked[e] && wb_line[e] == snp_miss_line) begin
        snp_wb_hit = 1'b1;
        snp_wb_id  = WbIdW'(e);
      end
    end
  end

  // a freed entry answers at once with garbage, so a read after release shows up as bad data
  assign snp_wb_rd_ready = !wb_valid[snp_wb_rd_id] || cycle >= wb_ready_at[snp_wb_rd_id];
  assign snp_wb_rd_data  = wb_data[snp_wb_rd_id];

  // scoreboard of outstanding snoops, indexed by snoop id
  bit                         sb_busy            [NumIds];
  line_t                      sb_line            [NumIds];
  adl_snp_op_e                sb_op              [NumIds];
  bit                         sb_req_tx          [NumIds];
  int                         sb_accept          [NumIds];
  bit                         sb_decided         [NumIds];
  adl_mesi_e                  sb_state           [NumIds];
  bit                         sb_data            [NumIds];
  line_data_t                 sb_expect          [NumIds];
  bit                         sb_update          [NumIds];
  logic        [SetWidth-1:0] sb_set             [NumIds];
  logic        [WayWidth-1:0] sb_way             [NumIds];
  bit                         sb_conflict        [NumIds];
  bit                         sb_rsp_seen        [NumIds];
  int                         sb_rsp_cycle       [NumIds];
  bit                         sb_dat_seen        [NumIds];
  bit                         sb_starved         [NumIds];
  bit                         sb_line_src        [NumIds];
  int                         sb_rows            [NumIds];

  int                         hn_credits;
  int                         outstanding;
  int                         rsp_credits_given;
  int                         rsp_credit_hist    [     3];
  int                         rsp_sent;
  int                         comp_ack_queue     [     $];
  int                         last_snoop_cycle;
  int                         credits_since_link;
  bit                         link_seen;
  int                         link_cycle;

  // coverage of the listed cases
  int cov_m_shared, cov_m_inval, cov_e_shared, cov_e_inval, cov_s_shared, cov_s_inval;
  int cov_wb_src, cov_absent, cov_d2_match, cov_w_hit, cov_conflict, cov_commit_mask;
  int cov_back_to_back, cov_starve_hold, cov_busy_block, cov_dat_stall, cov_rsp_late;

  // the busy ways of a cycle answer the victim set of the cycle before
  logic [SetWidth-1:0] busy_set_q = '0;
  bit line_read_q1;
  int cov_sig_shared;
  int cov_resv_e, cov_resv_m, cov_resv_tx, cov_resv_beside, cov_resv_judge, cov_resv_inval;
  int cov_resv_judge_busy;
  int cov_d1_tx, cov_d2_tx, cov_d1_m_data, cov_gang_mask, cov_load_match;
  bit starved_prev, link_prev;
  int
      cov_wb_entries,
      cov_wb_queue,
      cov_clean_copy_hit,
      cov_comp_acks,
      max_latency,
      max_outstanding,
      snoops_total;

  function automatic int find_way(input line_t line, output adl_line_state_t state);
    for (int w = 0; w < NumWays; w++) begin
      if (line_state[line_set(
              line
          )][w].mesi != MesiI && tag_q[line_set(
              line
          )][w] == line_tag(
              line
          )) begin
        state = line_state[line_set(line)][w];
        return w;
      end
    end
    state = '0;
    return -1;
  endfunction

  function automatic bit line_outstanding(input line_t line);
    for (int i = 0; i < NumIds; i++) if (sb_busy[i] && sb_line[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int wb_unacked(input line_t line);
    for (int e = 0; e < WbEntries; e++) begin
      if (wb_valid[e] && !wb_acked[e] && wb_line[e] == line) return e;
    end
    return -1;
  endfunction

  function automatic int wb_any(input line_t line);
    for (int e = 0; e < WbEntries; e++) if (wb_valid[e] && wb_line[e] == line) return e;
    return -1;
  endfunction

  // a line read that a snoop decided in the given cycle or earlier and has rows left to read
  function automatic bit read_pending(input logic [SetWidth-1:0] set, input int way,
                                      input int decided_by);
    for (int id = 0; id < NumIds; id++) begin
      if (sb_busy[id] && sb_decided[id] && sb_data[id] && sb_line_src[id] &&
          sb_rows[id] < RowsPerLine && sb_set[id] == set && int'(sb_way[id]) == way &&
          sb_accept[id] + 1 <= decided_by)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A victim chosen at this edge is judged in the next cycle. The fill engine takes a valid
  // line without W (in adl-base without R either), and never a way that a snoop decided to
  // read in this cycle or earlier and still reads. A dirty victim needs a free write-back
  // entry and none of its line.
  function automatic bit evict_allowed(input logic [SetWidth-1:0] set, input int way);
    adl_line_state_t state = line_state[set][way];
    line_t line = {tag_q[set][way], set};
    if (state.mesi == MesiI || state.w || (state.r && !SigBuild) || read_pending(set, way, cycle))
      return 1'b0;
    if (evict_phase != EvictIdle && evict_set == set && int'(evict_way) == way) return 1'b0;
    if (state.mesi == MesiM) begin
      if (wb_any(line) >= 0) return 1'b0;
      for (int e = 0; e < WbEntries; e++) if (!wb_valid[e]) return 1'b1;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic line_data_t read_line(input int way, input logic [SetWidth-1:0] set);
    line_data_t value;
    for (int r = 0; r < RowsPerLine; r++) value[r*RowBits+:RowBits] = data_q[way][{set, 2'(r)}];
    return value;
  endfunction

  function automatic line_t random_line();
    return {32'($urandom), 6'($urandom)};
  endfunction

  // a line present in the cache, chosen at random
  function automatic bit pick_present(output line_t line, input bit need_dirty);
    for (int tries = 0; tries < 32; tries++) begin
      int s = $urandom % NumSets;
      int w = $urandom % NumWays;
      if (line_state[s][w].mesi != MesiI && (!need_dirty || line_state[s][w].mesi == MesiM)) begin
        line = {tag_q[s][w], 6'(s)};
        return 1'b1;
      end
    end
    line = '0;
    return 1'b0;
  endfunction

  // one process for the home node, the models and the checks, so their order is fixed
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle          <= cycle + 1;
      snp_valid      <= 1'b0;
      rsp_credit     <= 1'b0;
      comp_ack_valid <= 1'b0;
      d2_intent      <= 1'b0;
      tag_starved    <= 1'b0;
      fill_resv_ways <= '0;
      evict_phase    <= EvictIdle;
      hn_credits        = 0;
      outstanding       = 0;
      rsp_credits_given = 0;
      rsp_sent          = 0;
      rsp_credit_hist   = '{0, 0, 0};
      comp_ack_queue.delete();
      credits_since_link = 0;
      link_seen = 1'b0;
      for (int i = 0; i < NumIds; i++) sb_busy[i] = 1'b0;
      line_read_q1 = 1'b0;
      for (int e = 0; e < WbEntries; e++) wb_valid[e] <= 1'b0;
      if (snp_credit || rsp_valid || snp_dat_valid || snp_data_req || snp_update_valid) begin
        fail("output active during reset");
      end
    end else begin
      cycle <= cycle + 1;
      check_cycle();
      drive_cycle();
      busy_set_q <= victim_set;
    end
  end

  // checks of the values of the cycle that ends at this edge
  task automatic check_cycle();
    adl_line_state_t state;
    int way;
    int credit_usable;

    // snoop credits
    // the credit flop samples link up and the starvation flag a cycle earlier
    if (snp_credit) begin
      if (!link_prev) fail("snoop credit before link up");
      if (starved_prev) fail("snoop credit in the cycle after tag_starved");
      hn_credits++;
      credits_since_link++;
      if (hn_credits + outstanding > Depth) begin
        fail($sformatf(
             "snoop credits %0d with %0d outstanding exceed the depth", hn_credits, outstanding));
      end
    end
    if (link_up && !link_seen) begin
      link_seen  = 1'b1;
      link_cycle = cycle;
    end
    if (link_seen && cycle > link_cycle && cycle - link_cycle <= Depth && !starved_prev &&
        !snp_credit) begin
      fail("initial snoop credits not returned one per cycle");
    end
    starved_prev = tag_starved;
    link_prev = link_up;
    if (tag_starved && link_up) cov_starve_hold++;

    // acceptance
    if (snp_valid) begin
      int id = int'(snp.id);
      sb_busy[id]     = 1'b1;
      sb_line[id]     = snp.addr;
      sb_op[id]       = snp.op;
      sb_req_tx[id]   = snp.req_tx;
      sb_accept[id]   = cycle;
      sb_decided[id]  = 1'b0;
      sb_rsp_seen[id] = 1'b0;
      sb_dat_seen[id] = 1'b0;
      sb_starved[id]  = 1'b0;
      sb_rows[id]     = 0;
      outstanding++;
      snoops_total++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (last_snoop_cycle == cycle - 1) cov_back_to_back++;
      last_snoop_cycle = cycle;
    end

    // s1: expected outcome from the model state of this cycle
    begin
      bit in_s1 = 1'b0;
      for (int id = 0; id < NumIds; id++) begin
        in_s1 |= sb_busy[id] && !sb_decided[id] && sb_accept[id] == cycle - 1;
      end
      if (snp_miss_valid != in_s1) fail("snp_miss_valid differs from a snoop in s1");
    end
    for (int id = 0; id < NumIds; id++) begin
      if (sb_busy[id] && !sb_decided[id] && sb_accept[id] == cycle - 1) begin
        bit shared = sb_op[id] == SnpShared;
        bit visible = !tx_commit && !tx_gang_clear;
        bit d2_match;
        bit fill_way;
        bit d2_tx;
        bit d1_tx;
        bit w_line;
        bit load_match;
        adl_mesi_e mesi;
        line_t line = sb_line[id];
        sb_decided[id]  = 1'b1;
        sb_update[id]   = 1'b0;
        sb_data[id]     = 1'b0;
        sb_line_src[id] = 1'b0;
        sb_state[id]    = MesiI;
        if (snp_tag_line != line || snp_miss_line != line) begin
          fail("s1 line outputs do not carry the snoop line");
        end
        way = find_way(line, state);
        // no queued write issues on a way that the fill engine holds, and S2 cancels the
        // queued drain after this cycle, so the drain makes the line neither M nor W
        fill_way = way >= 0 && fill_resv_ways[way];
        d2_match = dr_d2_valid && dr_d2_line == line && !fill_way;
        if (way >= 0 && dr_d2_valid && dr_d2_line == line && !directed_on) begin
          if (fill_way) begin
            if (state.mesi == MesiM) cov_resv_m++;
            else cov_resv_e++;
            if (dr_d2_tx && visible && !state.w) cov_resv_tx++;
            if (state.mesi == MesiE && evict_set == line_set(line) && int'(evict_way) == way) begin
              if (evict_phase == EvictJudge) cov_resv_judge++;
              if (evict_phase == EvictJudge && snp_data_req) cov_resv_judge_busy++;
              if (evict_phase == EvictInval) cov_resv_inval++;
            end
          end else if (fill_resv_ways != '0) begin
            cov_resv_beside++;
          end
        end
        d2_tx = d2_match && dr_d2_tx;
        d1_tx = dr_d1_valid && dr_d1_tx && dr_d1_line == line;
        w_line = way >= 0 && (state.w || d2_tx);
        load_match = (ld_c1_tx_valid && ld_c1_line == line) ||
                     (ld_c2_tx_valid && ld_c2_line == line);
        if (way >= 0) begin
          mesi = d2_match ? MesiM : state.mesi;
          sb_set[id] = line_set(line);
          sb_way[id] = WayWidth'(way);
          if (d2_match) cov_d2_match++;
          if (visible && d2_tx) cov_d2_tx++;
          if (visible && d1_tx) cov_d1_tx++;
          if ((w_line || d1_tx) && visible) begin
            // a line matched only by a drain in d1 keeps its committed data
            sb_state[id] = MesiI;
            if (mesi == MesiM && !w_line) begin
              sb_data[id]     = 1'b1;
              sb_line_src[id] = 1'b1;
              sb_expect[id]   = read_line(way, line_set(line));
              if (d2_match) begin
                sb_expect[id][int'(d2_row)*RowBits+:RowBits] = d2_data;
              end
              cov_d1_m_data++;
            end
            cov_w_hit++;
          end else begin
            sb_state[id] = shared ? MesiS : MesiI;
            if (mesi == MesiM) begin
              sb_data[id]     = 1'b1;
              sb_line_src[id] = 1'b1;
              sb_expect[id]   = read_line(way, line_set(line));
              if (d2_match) begin
                sb_expect[id][int'(d2_row)*RowBits+:RowBits] = d2_data;
              end
              if (wb_unacked(line) >= 0) cov_clean_copy_hit++;
            end
            if ((w_line || d1_tx || (!shared && state.r)) && !visible) begin
              cov_commit_mask++;
              if (!tx_commit) cov_gang_mask++;
            end
            case ({
              mesi, shared
            })
              {MesiM, 1'b1} : cov_m_shared++;
              {MesiM, 1'b0} : cov_m_inval++;
              {MesiE, 1'b1} : cov_e_shared++;
              {MesiE, 1'b0} : cov_e_inval++;
              {MesiS, 1'b1} : cov_s_shared++;
              default: cov_s_inval++;
            endcase
          end
          sb_update[id] = sb_state[id] < mesi;
        end else if (wb_unacked(line) >= 0) begin
          if (shared && SigBuild && sig_hit && visible) begin
            sb_state[id] = MesiS;
            cov_sig_shared++;
          end
          sb_data[id]   = 1'b1;
          sb_expect[id] = wb_data[wb_unacked(line)];
          cov_wb_src++;
          for (int j = 0; j < NumIds; j++) begin
            if (j != id && sb_busy[j] && sb_decided[j] && sb_data[j] && !sb_line_src[j] &&
                !sb_dat_seen[j] && wb_unacked(
                    sb_line[j]
                ) >= 0 && cycle < wb_ready_at[wb_unacked(
                    sb_line[j]
                )])
              cov_wb_queue++;
          end
        end else begin
          if (shared && SigBuild && sig_hit && visible) begin
            sb_state[id] = MesiS;
            cov_sig_shared++;
          end
          cov_absent++;
        end
        sb_conflict[id] = visible && (w_line || (way >= 0 && d1_tx) ||
                                      (!shared && ((way >= 0 && state.r) || load_match ||
                                                   (SigBuild && sig_hit))));
        if (sb_conflict[id]) cov_conflict++;
        if (sb_conflict[id] && !shared && load_match) cov_load_match++;
      end
    end

    // s2: state change and conflict
    begin
      bit seen_update = 1'b0;
      bit seen_conflict = 1'b0;
      for (int id = 0; id < NumIds; id++) begin
        if (sb_busy[id] && sb_decided[id] && sb_accept[id] == cycle - 2) begin
          if (sb_update[id]) begin
            seen_update = 1'b1;
            if (!snp_update_valid || snp_update_set != sb_set[id] || snp_update_way != sb_way[id] ||
                snp_update_state != sb_state[id]) begin
              fail($sformatf(
                   "snoop %0d: s2 update %0b set %0d way %0d state %0d, expected set %0d way %0d state %0d",
                   id,
                   snp_update_valid,
                   snp_update_set,
                   snp_update_way,
                   snp_update_state,
                   sb_set[id],
                   sb_way[id],
                   sb_state[id]
                   ));
            end
          end
          if (sb_conflict[id]) begin
            seen_conflict = 1'b1;
            if (!conflict_valid || conflict_line != sb_line[id] ||
                conflict_cause != (sb_req_tx[id] ? CauseConflict : CauseNontxConflict)) begin
              fail($sformatf("snoop %0d: conflict not reported", id));
            end
          end
        end
      end
      if (snp_update_valid && !seen_update) fail("unexpected s2 update");
      if (conflict_valid && !seen_conflict) fail("unexpected conflict");
      if (snp_s2_valid != snp_update_valid || snp_s2_set != snp_update_set ||
          snp_s2_way != snp_update_way) begin
        fail("s2 pipe cancel differs from the state update");
      end
    end

    // response credits: a credit takes one edge to count and one to send
    for (int id = 0; id < NumIds; id++) begin
      if (sb_busy[id] && !sb_rsp_seen[id] && cycle > sb_accept[id] &&
          rsp_credits_given - rsp_sent - int'(rsp_valid) <= 0) begin
        sb_starved[id] = 1'b1;
      end
    end
    credit_usable = rsp_credit_hist[1];
    rsp_credit_hist[2] = rsp_credit_hist[1];
    rsp_credit_hist[1] = rsp_credit_hist[0];
    rsp_credit_hist[0] = rsp_credits_given + int'(rsp_credit);
    rsp_credits_given += int'(rsp_credit);

    // responses
    if (rsp_valid) begin
      rsp_sent++;
      if (rsp_sent > credit_usable) fail("response sent without a credit");
      if (rsp.op == RspSnoop) begin
        int id = int'(rsp.id);
        int latency = cycle - sb_accept[id];
        if (!sb_busy[id] || !sb_decided[id] || sb_rsp_seen[id]) begin
          fail($sformatf("response for snoop %0d that is not waiting", id));
        end else begin
          for (int j = 0; j < NumIds; j++) begin
            if (sb_busy[j] && !sb_rsp_seen[j] && sb_accept[j] < sb_accept[id]) begin
              fail($sformatf("snoop %0d answered ahead of older snoop %0d", id, j));
            end
          end
          if (rsp.state != sb_state[id] || rsp.data != sb_data[id]) begin
            fail($sformatf(
                 "snoop %0d line 0x%0h: response state %0d data %0b, expected %0d %0b",
                 id,
                 sb_line[id],
                 rsp.state,
                 rsp.data,
                 sb_state[id],
                 sb_data[id]
                 ));
          end
          if (latency < RspNormal) fail("response before s3");
          if (latency > RspBound && !sb_starved[id]) begin
            fail($sformatf("snoop %0d answered after %0d cycles with credits", id, latency));
          end
          if (latency > RspNormal) cov_rsp_late++;
          if (!sb_starved[id] && latency > max_latency) max_latency = int'(latency);
          sb_rsp_seen[id]  = 1'b1;
          sb_rsp_cycle[id] = cycle;
        end
      end else begin
        if (comp_ack_queue.size() == 0) fail("completion ack without a request");
        else begin
          int expected_id = comp_ack_queue.pop_front();
          if (int'(rsp.id) != expected_id) fail("completion ack id");
        end
        for (int j = 0; j < NumIds; j++) begin
          if (sb_busy[j] && sb_decided[j] && !sb_rsp_seen[j] && sb_accept[j] <= cycle - RspNormal) begin
            fail($sformatf("completion ack sent ahead of the response of snoop %0d", j));
          end
        end
        cov_comp_acks++;
      end
    end
    if (comp_ack_valid && comp_ack_ready) comp_ack_queue.push_back(int'(comp_ack_id));

    // snoop data beats
    if (snp_dat_valid && !snp_dat_ready) cov_dat_stall++;
    if (snp_dat_valid && snp_dat_ready) begin
      int id = int'(snp_dat.id);
      if (snp_dat.op != DatSnoop) fail("snoop data beat with a write-back op");
      if (!sb_busy[id] || !sb_data[id] || sb_dat_seen[id]) begin
        fail($sformatf("unexpected data beat for snoop %0d", id));
      end else if (!sb_rsp_seen[id] || sb_rsp_cycle[id] >= cycle) begin
        fail($sformatf("data beat of snoop %0d ahead of its response", id));
      end else if (snp_dat.data != sb_expect[id]) begin
        fail($sformatf(
             "data beat of snoop %0d line 0x%0h differs from the %s",
             id,
             sb_line[id],
             sb_line_src[id] ? string'("cache line") : string'("write-back entry")
             ));
      end
      sb_dat_seen[id] = 1'b1;
    end

    // completion
    for (int id = 0; id < NumIds; id++) begin
      if (sb_busy[id] && sb_rsp_seen[id] && (!sb_data[id] || sb_dat_seen[id])) begin
        sb_busy[id] = 1'b0;
        outstanding--;
      end
    end

    // a snoop that reads the array keeps its way busy from s2 to the last row
    for (int id = 0; id < NumIds; id++) begin
      if (sb_busy[id] && sb_data[id] && sb_line_src[id] && sb_accept[id] == cycle - 2 && line_set(
              sb_line[id]
          ) == busy_set_q && !victim_busy_ways[sb_way[id]]) begin
        fail($sformatf("snoop %0d way not busy in s2", id));
      end
    end
    // no busy way in any set while the any flag is low
    if (!victim_busy_any) begin
      for (int id = 0; id < NumIds; id++) begin
        if (sb_busy[id] && sb_data[id] && sb_line_src[id] && sb_accept[id] == cycle - 2) begin
          fail($sformatf("snoop %0d reads its line in s2 with the busy flag low", id));
        end
      end
    end
    // the reservation leaves from a flop and names the way of the read of its cycle
    if (snp_resv_ways != (snp_data_req ? NumWays'(1) << snp_data_way : '0)) begin
      fail("snp_resv_ways differs from the data read");
    end
    if (snp_data_req) begin
      bit owner = 1'b0;
      for (int id = 0; id < NumIds; id++) begin
        if (sb_busy[id] && sb_data[id] && sb_line_src[id] && sb_way[id] == snp_data_way &&
            sb_set[id] == snp_data_row[DataMacroAddrWidth-1:RowSelWidth])
          owner = 1'b1;
      end
      if (!owner) fail("data array read for no waiting snoop");
    end

    // The any flag answers the cycle before. It is high exactly when a snoop had decided
    // in s1 to read its line and had rows of it left to read.
    if (victim_busy_any != line_read_q1) begin
      fail($sformatf("busy flag %0b, expected %0b", victim_busy_any, line_read_q1));
    end
    line_read_q1 = 1'b0;
    for (int id = 0; id < NumIds; id++) begin
      if (sb_busy[id] && sb_decided[id] && sb_data[id] && sb_line_src[id] &&
          sb_rows[id] < RowsPerLine)
        line_read_q1 = 1'b1;
    end
    if (snp_data_req) begin
      int reader = -1;
      for (int id = 0; id < NumIds; id++) begin
        if (sb_busy[id] && sb_decided[id] && sb_data[id] && sb_line_src[id] &&
            sb_way[id] == snp_data_way &&
            sb_set[id] == snp_data_row[DataMacroAddrWidth-1:RowSelWidth] &&
            sb_rows[id] < RowsPerLine && (reader < 0 || sb_accept[id] < sb_accept[reader]))
          reader = id;
      end
      if (reader >= 0) sb_rows[reader]++;
    end

    // write-back entries held while a snoop still reads them
    for (int e = 0; e < WbEntries; e++) begin
      if (snp_wb_hold[e] && !wb_valid[e]) fail($sformatf("hold on free write-back entry %0d", e));
    end
  endtask

  // stimulus for the next cycle, driven on this edge
  task automatic drive_cycle();
    logic [SetWidth-1:0] set;
    adl_line_state_t state;
    bit wb_claimed[WbEntries];
    bit d2_held;
    bit d2_new = 1'b0;
    evict_phase_e evict_next = EvictIdle;
    int resv_way = -1;
    bit evict_busy = evict_phase != EvictIdle;
    line_t evict_line = {tag_q[evict_set][evict_way], evict_set};
    int ready_delay = $urandom % 12;
    int ack_delay = $urandom % 20;
    for (int e = 0; e < WbEntries; e++) wb_claimed[e] = wb_valid[e];

    // tag copy 1 read and data read
    if (snp_tag_req) begin
      for (int w = 0; w < NumWays; w++) row_q[w] <= tag_q[snp_tag_set][w];
    end
    if (snp_data_req) rdata_q <= data_q[snp_data_way][snp_data_row];

    // dirty victim copied into the entry kept for it at the judgement
    if (evict_phase == EvictInval && evict_dirty) begin
      int slot = -1;
      for (int e = 0; e < WbEntries; e++) if (!wb_claimed[e] && slot < 0) slot = e;
      if (slot < 0) begin
        fail("no write-back entry for a judged dirty victim");
      end else begin
        wb_claimed[slot] = 1'b1;
        cov_wb_entries++;
        wb_valid[slot]    <= 1'b1;
        wb_line[slot]     <= evict_line;
        wb_acked[slot]    <= 1'b0;
        wb_ready_at[slot] <= cycle + 1 + ready_delay;
        wb_ack_at[slot]   <= cycle + 1 + ready_delay + ack_delay;
        wb_data[slot]     <= read_line(int'(evict_way), evict_set);
      end
    end

    // state writes in rising priority, so the snoop update lands last
    d2_held = dr_d2_valid && fill_resv_ways[d2_way];
    if (dr_d2_valid && !d2_held) begin
      line_state[d2_set][d2_way].mesi  <= MesiM;
      data_q[d2_way][{d2_set, d2_row}] <= d2_data;
      if (dr_d2_tx) line_state[d2_set][d2_way].w <= 1'b1;
    end

    // victim: copy a dirty line into the write-back buffer, then invalidate
    set = victim_set;
    if (chance(victim_rate) && (set == busy_set_q || !victim_busy_any)) begin
      int w = $urandom % NumWays;
      if (line_state[set][w].mesi != MesiI && !victim_busy_ways[w] &&
          !(d2_intent && d2_set == set && d2_way == WayWidth'(w)) &&
          !(evict_busy && evict_set == set && evict_way == WayWidth'(w))) begin
        line_t line = {tag_q[set][w], set};
        bit ok = 1'b1;
        if (line_state[set][w].mesi == MesiM) begin
          int slot = -1;
          for (int e = 0; e < WbEntries; e++) if (!wb_claimed[e] && slot < 0) slot = e;
          if (slot < 0 || wb_any(line) >= 0) ok = 1'b0;
          else begin
            wb_claimed[slot] = 1'b1;
            cov_wb_entries++;
            wb_valid[slot]    <= 1'b1;
            wb_line[slot]     <= line;
            wb_acked[slot]    <= 1'b0;
            wb_ready_at[slot] <= cycle + 1 + ready_delay;
            wb_ack_at[slot]   <= cycle + 1 + ready_delay + ack_delay;
            wb_data[slot]     <= read_line(w, set);
          end
        end
        if (ok) begin
          line_state[set][w] <= '0;
          cooldown[set][w] = 6;
        end
      end
    end

    // fill into an invalid way that no snoop still reads, never beside a snoop lookup
    if (chance(fill_rate) && !snp_tag_req && (set == busy_set_q || !victim_busy_any)) begin
      int w = $urandom % NumWays;
      if (line_state[set][w].mesi == MesiI && cooldown[set][w] == 0) begin
        if (victim_busy_ways[w]) cov_busy_block++;
        else begin
          line_t line;
          bit clash = 1'b0;
          line = {32'($urandom), set};
          if ($urandom % 4 == 0) line[LineAddrWidth-1:SetWidth] = 32'($urandom % 4);
          for (int v = 0; v < NumWays; v++) begin
            if (line_state[set][v].mesi != MesiI && tag_q[set][v] == line_tag(line)) clash = 1'b1;
          end
          if (!clash && !line_outstanding(line) && wb_any(line) < 0) begin
            tag_q[set][w] <= line_tag(line);
            line_state[set][w] <= '0;
            line_state[set][w].mesi <= chance(50) ? MesiE : MesiS;
            for (int r = 0; r < RowsPerLine; r++) begin
              data_q[w][{set, 2'(r)}] <= {$urandom, $urandom, $urandom, $urandom};
            end
          end
        end
      end
    end

    // clean copy of a dirty line; the line stays dirty
    if (chance(clean_rate)) begin
      line_t line;
      if (pick_present(line, 1'b1) && wb_any(line) < 0 && !(evict_busy && line == evict_line)) begin
        int slot = -1;
        int w = find_way(line, state);
        for (int e = 0; e < WbEntries; e++) if (!wb_claimed[e] && slot < 0) slot = e;
        if (slot >= 0) begin
          wb_claimed[slot] = 1'b1;
          cov_wb_entries++;
          wb_valid[slot]    <= 1'b1;
          wb_line[slot]     <= line;
          wb_acked[slot]    <= 1'b0;
          wb_ready_at[slot] <= cycle + 1 + ready_delay;
          wb_ack_at[slot]   <= cycle + 1 + ready_delay + ack_delay;
          wb_data[slot]     <= read_line(w, line_set(line));
        end
      end
    end

    // transactional read and write bits, write bits on dirty lines only
    if (chance(tx_rate)) begin
      line_t line;
      bit write_bit = chance(50);
      if (pick_present(line, write_bit) && !(write_bit && evict_busy && line == evict_line)) begin
        int w = find_way(line, state);
        if (write_bit) line_state[line_set(line)][w].w <= 1'b1;
        else line_state[line_set(line)][w].r <= 1'b1;
      end
    end

    // snoop update wins over every write above
    if (snp_update_valid) begin
      if (snp_update_state < line_state[snp_update_set][snp_update_way].mesi) begin
        line_state[snp_update_set][snp_update_way].mesi <= snp_update_state;
      end
      if (snp_update_state == MesiI) begin
        line_state[snp_update_set][snp_update_way].r <= 1'b0;
        line_state[snp_update_set][snp_update_way].w <= 1'b0;
      end
    end

    // the end of the second commit cycle clears every R and W
    if (tx_gang_clear) begin
      for (int s = 0; s < NumSets; s++) begin
        for (int w = 0; w < NumWays; w++) begin
          line_state[s][w].r <= 1'b0;
          line_state[s][w].w <= 1'b0;
        end
      end
    end

    // The eviction lands last, as in the tag array, and a clean victim's way takes the
    // first row of the new line with it. The row is written whatever a snoop in S1 decided
    // since the judgement, as the fill engine does, so a snoop that takes a clean victim
    // as M reads the new row.
    if (evict_phase == EvictInval) begin
      if (!fill_resv_ways[evict_way]) begin
        fail("victim invalidated in a way the fill engine does not hold");
      end
      if (!evict_dirty) begin
        data_q[evict_way][{evict_set, 2'd0}] <= {$urandom, $urandom, $urandom, $urandom};
      end
      line_state[evict_set][evict_way] <= '0;
      cooldown[evict_set][evict_way] = 6;
    end

    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) if (cooldown[s][w] > 0) cooldown[s][w]--;
    end

    // write-back acknowledgements, and release once no snoop holds the entry
    for (int e = 0; e < WbEntries; e++) begin
      if (wb_valid[e] && !wb_acked[e] && cycle >= wb_ack_at[e] && cycle >= wb_ready_at[e]) begin
        wb_acked[e] <= 1'b1;
      end
      // an entry may be freed in the cycle of its acknowledgement
      if (wb_valid[e] && (wb_acked[e] || (cycle >= wb_ack_at[e] && cycle >= wb_ready_at[e])) &&
          !snp_wb_hold[e] && chance(
              free_rate
          )) begin
        wb_valid[e] <= 1'b0;
        wb_data[e]  <= {16{$urandom}};
      end
    end

    // Fill engine of the next cycle. A judged victim is invalidated unless it is given up,
    // as a dirty one is while a snoop of its line is in S1, without a free write-back entry
    // or beside a clean copy of its line.
    if (evict_phase == EvictJudge) begin
      adl_line_state_t judged = line_state[evict_set][evict_way];
      bit dirty = judged.mesi == MesiM;
      bit slot_free = 1'b0;
      for (int e = 0; e < WbEntries; e++) slot_free |= !wb_claimed[e];
      if (judged.mesi != MesiI && !judged.w && !(judged.r && !SigBuild) &&
          !(dirty && ((snp_miss_valid && snp_miss_line == evict_line) || !slot_free ||
                      wb_any(evict_line) >= 0))) begin
        evict_next  = EvictInval;
        evict_dirty <= dirty;
        resv_way    = int'(evict_way);
      end
    end

    // Next queued drain: one aimed at the snoop that enters S1, often with a fill access in
    // that cycle, which is the judging cycle of the line, a hold of its way or another way.
    // Otherwise a held drain stays queued, or a present line is drained.
    d2_intent <= d2_held;
    if (snp_valid && (chance(d2_snoop_rate) ||
                      (evict_next == EvictInval && snp.addr == evict_line))) begin
      int w = find_way(snp.addr, state);
      if (w >= 0 && state.mesi inside {MesiE, MesiM}) begin
        d2_new = 1'b1;
        d2_set <= line_set(snp.addr);
        d2_way <= WayWidth'(w);
        if (evict_next == EvictIdle && chance(resv_snoop_rate)) begin
          case ($urandom % 4)
            0, 1: begin
              // a dirty victim is not judged while a snoop of its line is in S1
              resv_way = w;
              if (state.mesi == MesiE && evict_allowed(line_set(snp.addr), w)) begin
                evict_next = EvictJudge;
                evict_set <= line_set(snp.addr);
                evict_way <= WayWidth'(w);
              end
            end
            2: resv_way = w;
            default: resv_way = (w + 1 + int'($urandom % (NumWays - 1))) % NumWays;
          endcase
        end
      end
    end else if (!d2_held && chance(drain_rate)) begin
      line_t line;
      if (pick_present(line, 1'b0)) begin
        d2_new = 1'b1;
        d2_set <= line_set(line);
        d2_way <= WayWidth'(find_way(line, state));
      end
    end
    if (d2_new) begin
      d2_intent    <= 1'b1;
      d2_tx_intent <= chance(tx_rate * 2);
      d2_row       <= RowSelWidth'($urandom);
      d2_data      <= {$urandom, $urandom, $urandom, $urandom};
    end

    // otherwise a victim of a random line, an S victim without a judging cycle, or a random way
    if (evict_next == EvictIdle && resv_way < 0) begin
      line_t line;
      if (chance(evict_rate) && pick_present(line, 1'b0)) begin
        int w = find_way(line, state);
        if (evict_allowed(line_set(line), w)) begin
          evict_next = state.mesi == MesiS ? EvictInval : EvictJudge;
          evict_set   <= line_set(line);
          evict_way   <= WayWidth'(w);
          evict_dirty <= 1'b0;
          resv_way    = w;
        end
      end else if (chance(resv_rate)) begin
        resv_way = int'($urandom % NumWays);
      end
    end

    // other pipe and miss inputs, the victim set often on a snooped set
    begin
      int reader = -1;
      for (int id = 0; id < NumIds; id++) begin
        if (sb_busy[id] && sb_decided[id] && sb_line_src[id] && !sb_dat_seen[id]) reader = id;
      end
      if (chance(40)) victim_set <= victim_set;
      else if (chance(30)) victim_set <= SetWidth'($urandom);
      else if (reader >= 0 && chance(50)) victim_set <= line_set(sb_line[reader]);
      else if (snp_valid) victim_set <= line_set(snp.addr);
      else victim_set <= line_set(snp_tag_line);
    end
    snp_mshr_hit   <= chance(20);
    dr_d1_valid    <= chance(d1_rate);
    dr_d1_line     <= snp_valid && chance(30) ? snp.addr : random_line();
    dr_d1_tx       <= chance(tx_rate * 2);
    // a commit is a first cycle followed by the gang clear
    tx_commit      <= chance(tx_rate) && !tx_commit && !tx_gang_clear;
    tx_gang_clear  <= tx_commit;
    sig_hit        <= chance(tx_rate);
    ld_c1_tx_valid <= chance(tx_rate);
    ld_c2_tx_valid <= chance(tx_rate);
    ld_c1_line     <= snp_valid && chance(50) ? snp.addr : random_line();
    ld_c2_line     <= snp_valid && chance(50) ? snp.addr : random_line();

    // home node side: credits, backpressure and completion acks
    tag_starved    <= chance(starve_rate) ? 1'b1 : (tag_starved && chance(70));
    rsp_credit     <= link_up && chance(rsp_credit_rate) && rsp_credits_given - rsp_sent < 12;
    snp_dat_ready  <= chance(dat_ready_rate);
    if (!comp_ack_valid || comp_ack_ready) begin
      comp_ack_valid <= chance(comp_ack_rate);
      comp_ack_id    <= MshrIdW'($urandom);
    end

    // next snoop, one line at a time, within the credits held
    snp_valid <= 1'b0;
    if (forced_line.size() != 0 && hn_credits > 0 && !line_outstanding(forced_line[0])) begin
      int id = -1;
      for (int i = 0; i < NumIds; i++) if (!sb_busy[i] && id < 0) id = i;
      if (id >= 0) begin
        snp_valid  <= 1'b1;
        snp.op     <= forced_op.pop_front();
        snp.id     <= SnoopIdWidth'(id);
        snp.req_tx <= 1'b0;
        snp.addr   <= forced_line.pop_front();
        hn_credits--;
      end
    end else if (issue_on && hn_credits > 0 && (burst_mode || chance(snoop_rate))) begin
      int id = -1;
      line_t line;
      int pick = $urandom % 100;
      for (int i = 0; i < NumIds; i++) begin
        int candidate = (i + int'($urandom % NumIds)) % NumIds;
        if (!sb_busy[candidate] && id < 0 && !(snp_valid && int'(snp.id) == candidate))
          id = candidate;
      end
      if (pick >= 100 - wb_snoop_rate) begin
        int e = -1;
        bit unready_first = chance(50);
        line = random_line();
        for (int k = 0; k < WbEntries; k++) begin
          int c = (k + int'($urandom % WbEntries)) % WbEntries;
          if (wb_valid[c] && !wb_acked[c] && !line_outstanding(
                  wb_line[c]
              ) && (e < 0 || (unready_first && cycle < wb_ready_at[c])))
            e = c;
        end
        if (e >= 0) line = wb_line[e];
      end else if (pick < 55) begin
        if (!pick_present(line, pick < 30)) line = random_line();
      end else begin
        line = random_line();
      end
      if (id >= 0 && !line_outstanding(line) && !(snp_valid && snp.addr == line)) begin
        snp_valid  <= 1'b1;
        snp.op     <= chance(50) ? SnpShared : SnpInval;
        snp.id     <= SnoopIdWidth'(id);
        snp.req_tx <= chance(50);
        snp.addr   <= line;
        hn_credits--;
        // the fill engine sometimes judges the line in its acceptance cycle, so that its S1
        // is the invalidation cycle
        if (evict_next == EvictIdle && resv_way < 0 && chance(evict_snoop_rate)) begin
          int w = find_way(line, state);
          if (w >= 0 && state.mesi inside {MesiE, MesiM} && evict_allowed(line_set(line), w)) begin
            evict_next = EvictJudge;
            evict_set <= line_set(line);
            evict_way <= WayWidth'(w);
            resv_way  = w;
          end
        end
      end
    end

    evict_phase    <= evict_next;
    fill_resv_ways <= resv_way >= 0 ? NumWays'(1) << resv_way : '0;
  endtask

  task automatic init_cache();
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        adl_mesi_e mesi;
        case ($urandom % 4)
          0: mesi = MesiI;
          1: mesi = MesiS;
          2: mesi = MesiE;
          default: mesi = MesiM;
        endcase
        tag_q[s][w] = 32'(w * 1000 + $urandom % 997);
        line_state[s][w] = '0;
        line_state[s][w].mesi = mesi;
        cooldown[s][w] = 0;
        for (int r = 0; r < RowsPerLine; r++) begin
          data_q[w][{6'(s), 2'(r)}] = {$urandom, $urandom, $urandom, $urandom};
        end
      end
    end
    for (int e = 0; e < WbEntries; e++) begin
      wb_valid[e] = 1'b0;
      wb_acked[e] = 1'b0;
      wb_line[e] = '0;
      wb_ready_at[e] = 0;
      wb_ack_at[e] = 0;
      wb_data[e] = '0;
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n   <= 1'b0;
    link_up <= 1'b0;
    issue_on = 1'b0;
    repeat (cycles) @(posedge clk);
    init_cache();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    link_up <= 1'b1;
  endtask

  task automatic drain_all(input int limit);
    int waited = 0;
    int saved_starve = starve_rate;
    issue_on = 1'b0;
    rsp_credit_rate = 100;
    dat_ready_rate = 100;
    starve_rate = 0;
    while ((outstanding != 0 || hn_credits != Depth || forced_line.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding != 0) fail($sformatf("%0d snoops never completed", outstanding));
    if (hn_credits != Depth)
      fail($sformatf("home node holds %0d snoop credits after draining", hn_credits));
    starve_rate = saved_starve;
  endtask

  task automatic run_phase(input string name, input int cycles);
    $display("phase %s, %0d cycles", name, cycles);
    issue_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain_all(2000);
  endtask

  // fill engine access in the S1 cycle: none, a hold of the hit way or of another way, or
  // the judging or the invalidation cycle of the line as a victim
  typedef enum int {
    ResvNone,
    ResvHitWay,
    ResvOtherWay,
    ResvJudge,
    ResvInval
  } dir_resv_e;

  // Directed snoops. The line and its set are placed at a negedge, the snoop
  // is driven for one cycle, and the inputs of its S1 cycle are set at the
  // next negedge. The outcome is checked against the expected values given
  // with each case, beside the scoreboard.
  typedef struct {
    adl_snp_op_e op;
    bit          req_tx;
    bit          present;
    adl_mesi_e   mesi;
    bit          r;
    bit          w;
    bit          wb_entry;
    bit          commit;
    bit          gang_clear;
    bit          sig;
    bit          c1_load;
    bit          c2_load;
    bit          d1;
    bit          d1_tx;
    bit          d2;
    bit          d2_tx;
    dir_resv_e   resv;
    bit          busy_port;
  } dir_setup_t;

  int dir_cases = 0;

  function automatic dir_setup_t dir_blank(input adl_snp_op_e op, input adl_mesi_e mesi);
    dir_setup_t c;
    c.op = op;
    c.req_tx = 1'b0;
    c.present = mesi != MesiI;
    c.mesi = mesi;
    c.r = 1'b0;
    c.w = 1'b0;
    c.wb_entry = 1'b0;
    c.commit = 1'b0;
    c.gang_clear = 1'b0;
    c.sig = 1'b0;
    c.c1_load = 1'b0;
    c.c2_load = 1'b0;
    c.d1 = 1'b0;
    c.d1_tx = 1'b0;
    c.d2 = 1'b0;
    c.d2_tx = 1'b0;
    c.resv = ResvNone;
    c.busy_port = 1'b0;
    return c;
  endfunction

  task automatic dir_snoop(input string name, input dir_setup_t c, input adl_mesi_e exp_state,
                           input bit exp_data, input bit exp_from_line, input bit exp_conflict);
    int id = -1;
    int slot = -1;
    int way = 2;
    int waited;
    logic [SetWidth-1:0] set;
    logic [SetWidth-1:0] busy_set;
    line_t line;
    line_data_t expect_data;
    bit seen_rsp = 1'b0;
    bit seen_dat = 1'b0;

    // a commit left over from the random phases would clear the R and W set up below
    while (outstanding != 0 || hn_credits < 2 || tx_commit || tx_gang_clear ||
           evict_phase != EvictIdle)
      @(posedge clk);
    @(negedge clk);
    dir_cases++;
    set = SetWidth'(40 + dir_cases % 20);
    busy_set = set + 1'b1;
    line = {32'hD000_0000 | 32'(dir_cases), set};

    // the set holds only this line, and only the entry given holds a copy
    for (int w = 0; w < NumWays; w++) line_state[set][w] = '0;
    if (c.present) begin
      tag_q[set][way] = line_tag(line);
      line_state[set][way] = '{mesi: c.mesi, r: c.r, w: c.w};
      for (int r = 0; r < RowsPerLine; r++) begin
        data_q[way][{set, 2'(r)}] = {$urandom, $urandom, $urandom, $urandom};
      end
    end
    if (c.wb_entry) begin
      for (int e = 0; e < WbEntries; e++) if (!wb_valid[e] && slot < 0) slot = e;
      if (slot < 0) fail($sformatf("directed %s: no free write-back entry", name));
      else begin
        wb_valid[slot]    = 1'b1;
        wb_line[slot]     = line;
        wb_acked[slot]    = 1'b0;
        wb_ready_at[slot] = cycle;
        wb_ack_at[slot]   = cycle + 100000;
        wb_data[slot]     = {16{$urandom}};
      end
    end

    // a snoop of a dirty line in the next set, one cycle ahead, whose line read keeps the
    // data port busy through the S1 cycle of this snoop
    if (c.busy_port) begin
      int busy_id = -1;
      line_t busy_line = {32'hE000_0000 | 32'(dir_cases), busy_set};
      for (int w = 0; w < NumWays; w++) line_state[busy_set][w] = '0;
      tag_q[busy_set][5] = line_tag(busy_line);
      line_state[busy_set][5] = '{mesi: MesiM, r: 1'b0, w: 1'b0};
      for (int r = 0; r < RowsPerLine; r++) begin
        data_q[5][{busy_set, 2'(r)}] = {$urandom, $urandom, $urandom, $urandom};
      end
      for (int i = 0; i < NumIds; i++) if (!sb_busy[i] && busy_id < 0) busy_id = i;
      snp_valid  = 1'b1;
      snp.op     = SnpShared;
      snp.id     = SnoopIdWidth'(busy_id);
      snp.req_tx = 1'b0;
      snp.addr   = busy_line;
      hn_credits--;
      @(negedge clk);
    end

    // acceptance cycle; a commit whose second cycle is the S1 cycle starts here, and so
    // does the judging cycle of a victim invalidated in the S1 cycle
    for (int i = 0; i < NumIds; i++) if (!sb_busy[i] && id < 0) id = i;
    snp_valid  = 1'b1;
    snp.op     = c.op;
    snp.id     = SnoopIdWidth'(id);
    snp.req_tx = c.req_tx;
    snp.addr   = line;
    hn_credits--;
    if (c.gang_clear) tx_commit = 1'b1;
    if (c.resv == ResvInval) begin
      evict_phase    = EvictJudge;
      evict_set      = set;
      evict_way      = WayWidth'(way);
      fill_resv_ways = NumWays'(1) << way;
    end

    // S1 cycle
    @(negedge clk);
    tx_commit      = c.commit;
    sig_hit        = c.sig;
    ld_c1_tx_valid = c.c1_load;
    ld_c1_line     = line;
    ld_c2_tx_valid = c.c2_load;
    ld_c2_line     = line;
    dr_d1_valid    = c.d1;
    dr_d1_line     = line;
    dr_d1_tx       = c.d1_tx;
    d2_intent      = c.d2;
    d2_set         = set;
    d2_way         = WayWidth'(way);
    d2_tx_intent   = c.d2_tx;
    d2_row         = 2'd1;
    d2_data        = {$urandom, $urandom, $urandom, $urandom};
    case (c.resv)
      ResvHitWay: fill_resv_ways = NumWays'(1) << way;
      ResvOtherWay: fill_resv_ways = NumWays'(1) << (way + 1);
      ResvJudge: begin
        evict_phase    = EvictJudge;
        evict_set      = set;
        evict_way      = WayWidth'(way);
        fill_resv_ways = NumWays'(1) << way;
      end
      default: ;
    endcase
    if (tx_gang_clear !== c.gang_clear)
      fail($sformatf("directed %s: gang clear not lined up", name));
    if (c.resv == ResvInval && (evict_phase != EvictInval || fill_resv_ways != NumWays'(1) << way))
      fail($sformatf("directed %s: victim not invalidated in the S1 cycle", name));
    if (c.busy_port && !snp_data_req) fail($sformatf("directed %s: data port idle in S1", name));
    // in S1 the pending flag reads the state flops and the signature only,
    // without the commit mask
    #1;
    if (conflict_pending !== ((c.present && (c.w || (c.op == SnpInval && c.r))) ||
                              (SigBuild && c.op == SnpInval && c.sig))) begin
      fail($sformatf("directed %s: conflict pending %b in S1", name, conflict_pending));
    end

    // expected data, with the row that the drain in d2 writes at this edge unless the fill
    // engine holds its way
    if (exp_from_line) begin
      expect_data = read_line(way, set);
      if (c.d2 && !fill_resv_ways[way]) expect_data[RowBits+:RowBits] = d2_data;
    end else if (slot >= 0) begin
      expect_data = wb_data[slot];
    end

    // S2 cycle
    @(negedge clk);
    if (conflict_valid !== exp_conflict || conflict_pending !== exp_conflict) begin
      fail($sformatf(
           "directed %s: conflict %b pending %b in S2, expected %b",
           name,
           conflict_valid,
           conflict_pending,
           exp_conflict
           ));
    end
    if (exp_conflict && (conflict_line !== line ||
                         conflict_cause !== (c.req_tx ? CauseConflict : CauseNontxConflict))) begin
      fail($sformatf("directed %s: conflict line or cause", name));
    end

    // response and data beat
    waited = 0;
    while (waited < 40 && !(seen_rsp && (seen_dat || !exp_data))) begin
      @(negedge clk);
      waited++;
      if (rsp_valid && rsp.op == RspSnoop && int'(rsp.id) == id) begin
        seen_rsp = 1'b1;
        if (rsp.state !== exp_state || rsp.data !== exp_data) begin
          fail($sformatf(
               "directed %s: response state %s data %b, expected %s %b",
               name,
               rsp.state.name(),
               rsp.data,
               exp_state.name(),
               exp_data
               ));
        end
      end
      if (snp_dat_valid && snp_dat_ready && int'(snp_dat.id) == id) begin
        seen_dat = 1'b1;
        if (!exp_data) fail($sformatf("directed %s: unexpected snoop data", name));
        else if (snp_dat.data !== expect_data) begin
          fail($sformatf("directed %s: snoop data from the wrong source", name));
        end
      end
    end
    if (!seen_rsp) fail($sformatf("directed %s: no response", name));
    if (exp_data && !seen_dat) fail($sformatf("directed %s: no snoop data", name));
    while (outstanding != 0) @(negedge clk);
    if (slot >= 0) wb_valid[slot] = 1'b0;
    for (int w = 0; w < NumWays; w++) line_state[set][w] = '0;
    if (c.busy_port) for (int w = 0; w < NumWays; w++) line_state[busy_set][w] = '0;
  endtask

  task automatic directed_phase();
    dir_setup_t c;
    int saved_d1 = d1_rate;
    int saved_d2 = d2_snoop_rate;
    int saved_victim = victim_rate;
    int saved_fill = fill_rate;
    int saved_clean = clean_rate;
    int saved_drain = drain_rate;
    int saved_starve = starve_rate;
    int saved_resv = resv_rate;
    int saved_evict = evict_rate;
    int saved_resv_snoop = resv_snoop_rate;
    int saved_evict_snoop = evict_snoop_rate;
    $display("phase directed");
    issue_on = 1'b0;
    directed_on = 1'b1;
    resv_rate = 0;
    evict_rate = 0;
    resv_snoop_rate = 0;
    evict_snoop_rate = 0;
    d1_rate = 0;
    d2_snoop_rate = 0;
    victim_rate = 0;
    fill_rate = 0;
    clean_rate = 0;
    drain_rate = 0;
    starve_rate = 0;
    tx_rate = 0;
    rsp_credit_rate = 100;
    dat_ready_rate = 100;
    drain_all(200);

    // read set: SNP_INVAL conflicts, SNP_SHARED is answered as outside transactions
    c = dir_blank(SnpInval, MesiE);
    c.r = 1'b1;
    c.req_tx = 1'b1;
    dir_snoop("inval on R, E", c, MesiI, 0, 0, 1);
    c   = dir_blank(SnpInval, MesiM);
    c.r = 1'b1;
    dir_snoop("inval on R, M", c, MesiI, 1, 1, 1);
    c = dir_blank(SnpShared, MesiM);
    c.r = 1'b1;
    c.req_tx = 1'b1;
    dir_snoop("shared on R, M", c, MesiS, 1, 1, 0);
    c   = dir_blank(SnpShared, MesiS);
    c.r = 1'b1;
    dir_snoop("shared on R, S", c, MesiS, 0, 0, 0);

    // write set: either snoop conflicts and is answered I without data
    c   = dir_blank(SnpShared, MesiM);
    c.w = 1'b1;
    dir_snoop("shared on W", c, MesiI, 0, 0, 1);
    c = dir_blank(SnpInval, MesiM);
    c.r = 1'b1;
    c.w = 1'b1;
    c.req_tx = 1'b1;
    dir_snoop("inval on R and W", c, MesiI, 0, 0, 1);

    // a clean copy still in the write-back buffer: data from the line
    c = dir_blank(SnpShared, MesiM);
    c.wb_entry = 1'b1;
    dir_snoop("shared beside a clean copy", c, MesiS, 1, 1, 0);
    c = dir_blank(SnpInval, MesiM);
    c.wb_entry = 1'b1;
    dir_snoop("inval beside a clean copy", c, MesiI, 1, 1, 0);

    // commit: the first and second cycle see the sets clear, the cycle before does not
    c = dir_blank(SnpInval, MesiM);
    c.w = 1'b1;
    c.commit = 1'b1;
    dir_snoop("inval on W in the first commit cycle", c, MesiI, 1, 1, 0);
    c = dir_blank(SnpShared, MesiM);
    c.w = 1'b1;
    c.gang_clear = 1'b1;
    dir_snoop("shared on W in the second commit cycle", c, MesiS, 1, 1, 0);
    c = dir_blank(SnpInval, MesiE);
    c.r = 1'b1;
    c.gang_clear = 1'b1;
    dir_snoop("inval on R in the second commit cycle", c, MesiI, 0, 0, 0);
    c   = dir_blank(SnpShared, MesiM);
    c.w = 1'b1;
    dir_snoop("shared on W in the cycle before the commit", c, MesiI, 0, 0, 1);

    // transactional loads in C1 and C2 count as R
    c = dir_blank(SnpInval, MesiE);
    c.c1_load = 1'b1;
    dir_snoop("inval with a load in C1", c, MesiI, 0, 0, 1);
    c = dir_blank(SnpInval, MesiS);
    c.c2_load = 1'b1;
    c.req_tx = 1'b1;
    dir_snoop("inval with a load in C2", c, MesiI, 0, 0, 1);
    c = dir_blank(SnpShared, MesiE);
    c.c1_load = 1'b1;
    c.c2_load = 1'b1;
    dir_snoop("shared with loads in C1 and C2", c, MesiS, 0, 0, 0);

    // transactional drains in D1 and D2 count as W
    c = dir_blank(SnpShared, MesiE);
    c.d2 = 1'b1;
    c.d2_tx = 1'b1;
    dir_snoop("shared with a transactional drain in D2", c, MesiI, 0, 0, 1);
    c = dir_blank(SnpShared, MesiE);
    c.d2 = 1'b1;
    dir_snoop("shared with a plain drain in D2", c, MesiS, 1, 1, 0);
    c = dir_blank(SnpShared, MesiE);
    c.d1 = 1'b1;
    c.d1_tx = 1'b1;
    dir_snoop("shared with a transactional drain in D1", c, MesiI, 0, 0, 1);
    c = dir_blank(SnpInval, MesiM);
    c.d1 = 1'b1;
    c.d1_tx = 1'b1;
    dir_snoop("inval with a transactional drain in D1 on M", c, MesiI, 1, 1, 1);
    c = dir_blank(SnpInval, MesiE);
    c.d1 = 1'b1;
    dir_snoop("inval with a plain drain in D1", c, MesiI, 0, 0, 0);

    // While the fill engine holds the hit way, a queued drain makes the line neither M nor
    // W, and it does not write. A dirty line still sends its data.
    c = dir_blank(SnpShared, MesiE);
    c.d2 = 1'b1;
    c.resv = ResvHitWay;
    dir_snoop("shared on E with a queued drain and the fill engine on its way", c, MesiS, 0, 0, 0);
    c = dir_blank(SnpInval, MesiE);
    c.d2 = 1'b1;
    c.resv = ResvHitWay;
    dir_snoop("inval on E with a queued drain and the fill engine on its way", c, MesiI, 0, 0, 0);
    c = dir_blank(SnpShared, MesiE);
    c.d2 = 1'b1;
    c.d2_tx = 1'b1;
    c.resv = ResvHitWay;
    dir_snoop("shared on E with a transactional queued drain and the fill engine on its way", c,
              MesiS, 0, 0, 0);
    c = dir_blank(SnpShared, MesiM);
    c.d2 = 1'b1;
    c.resv = ResvHitWay;
    dir_snoop("shared on M with a queued drain and the fill engine on its way", c, MesiS, 1, 1, 0);
    c = dir_blank(SnpShared, MesiE);
    c.d2 = 1'b1;
    c.resv = ResvOtherWay;
    dir_snoop("shared on E with a queued drain and the fill engine on another way", c, MesiS, 1,
              1, 0);

    // A clean victim's way takes the first row of the new line in the invalidation cycle.
    // A snoop in S1 in that cycle or in the judging cycle before it sends no data, also
    // when its line read would have waited behind another one.
    c = dir_blank(SnpShared, MesiE);
    c.d2 = 1'b1;
    c.resv = ResvInval;
    dir_snoop("shared on E with a queued drain in the invalidation cycle of its way", c, MesiS, 0,
              0, 0);
    c = dir_blank(SnpShared, MesiE);
    c.d2 = 1'b1;
    c.resv = ResvJudge;
    c.busy_port = 1'b1;
    dir_snoop("shared on E with a queued drain in the judging cycle of its way, port busy", c,
              MesiS, 0, 0, 0);

    // signature, which the base build ignores
    c = dir_blank(SnpShared, MesiI);
    c.sig = 1'b1;
    dir_snoop("shared on a signature hit", c, SigBuild ? MesiS : MesiI, 0, 0, 0);
    c = dir_blank(SnpShared, MesiI);
    c.sig = 1'b1;
    c.wb_entry = 1'b1;
    dir_snoop("shared on a signature hit with a write-back entry", c, SigBuild ? MesiS : MesiI, 1,
              0, 0);
    c = dir_blank(SnpInval, MesiI);
    c.sig = 1'b1;
    dir_snoop("inval on a signature hit", c, MesiI, 0, 0, SigBuild);
    c = dir_blank(SnpInval, MesiI);
    c.sig = 1'b1;
    c.wb_entry = 1'b1;
    c.req_tx = 1'b1;
    dir_snoop("inval on a signature hit with a write-back entry", c, MesiI, 1, 0, SigBuild);
    c = dir_blank(SnpInval, MesiE);
    c.sig = 1'b1;
    dir_snoop("inval on a signature hit of a held line", c, MesiI, 0, 0, SigBuild);
    c = dir_blank(SnpShared, MesiI);
    c.sig = 1'b1;
    c.commit = 1'b1;
    dir_snoop("shared on a signature hit in the first commit cycle", c, MesiI, 0, 0, 0);
    c = dir_blank(SnpInval, MesiI);
    c.sig = 1'b1;
    c.gang_clear = 1'b1;
    dir_snoop("inval on a signature hit in the second commit cycle", c, MesiI, 0, 0, 0);

    d1_rate = saved_d1;
    d2_snoop_rate = saved_d2;
    victim_rate = saved_victim;
    fill_rate = saved_fill;
    clean_rate = saved_clean;
    drain_rate = saved_drain;
    starve_rate = saved_starve;
    resv_rate = saved_resv;
    evict_rate = saved_evict;
    resv_snoop_rate = saved_resv_snoop;
    evict_snoop_rate = saved_evict_snoop;
    directed_on = 1'b0;
    $display("directed cases %0d", dir_cases);
  endtask

  int unsigned seed = 1;
  bit done = 1'b0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    link_up = 1'b0;
    snp = '0;
    tag_starved = 1'b0;
    snp_dat_ready = 1'b1;
    victim_set = '0;
    comp_ack_id = '0;
    ld_c1_line = '0;
    ld_c2_line = '0;
    dr_d1_line = '0;
    dr_d1_valid = 1'b0;
    snp_mshr_hit = 1'b0;
    tx_commit = 1'b0;
    tx_gang_clear = 1'b0;
    dr_d1_tx = 1'b0;
    d2_tx_intent = 1'b0;
    starved_prev = 1'b0;
    link_prev = 1'b0;
    sig_hit = 1'b0;
    ld_c1_tx_valid = 1'b0;
    ld_c2_tx_valid = 1'b0;
    d2_set = '0;
    d2_way = '0;
    d2_row = '0;
    d2_data = '0;
    fill_resv_ways = '0;
    evict_phase = EvictIdle;
    evict_set = '0;
    evict_way = '0;
    evict_dirty = 1'b0;
    for (int w = 0; w < NumWays; w++) row_q[w] = '0;
    rdata_q = '0;
    last_snoop_cycle = -10;

    do_reset(4);

    // credits come back one per cycle after link up
    repeat (Depth + 2) @(posedge clk);
    if (hn_credits != Depth) fail($sformatf("%0d initial snoop credits", hn_credits));

    // plenty of response credits: every response in s3, four snoops back to back
    burst_mode = 1'b1;
    rsp_credit_rate = 100;
    run_phase("burst", 400);
    if (max_latency != RspNormal) fail($sformatf("latency %0d with free credits", max_latency));
    burst_mode = 1'b0;

    // random mix with backpressure on data, responses and credits
    snoop_rate = 60;
    rsp_credit_rate = 40;
    dat_ready_rate = 50;
    comp_ack_rate = 30;
    starve_rate = 5;
    run_phase("backpressure", Cycles / 4);

    // long stalls of the snoop data path and of the tag copy
    dat_ready_rate = 5;
    starve_rate = 20;
    rsp_credit_rate = 70;
    run_phase("stalls", Cycles / 8);

    // snoops on write-back entries that are still being copied
    victim_rate = 70;
    fill_rate = 70;
    clean_rate = 30;
    wb_snoop_rate = 70;
    snoop_rate = 80;
    drain_rate = 70;
    dat_ready_rate = 60;
    run_phase("write-back", Cycles / 8);
    victim_rate = 10;
    fill_rate = 20;
    clean_rate = 5;
    wb_snoop_rate = 25;
    drain_rate = 20;

    // a snoop whose entry is acknowledged while it waits behind an older entry still being copied
    victim_rate = 0;
    fill_rate = 0;
    clean_rate = 0;
    drain_rate = 0;
    evict_rate = 0;
    free_rate = 100;
    while (evict_phase != EvictIdle) @(posedge clk);
    for (int round = 0; round < 8; round++) begin
      automatic line_t first = {32'hF000_0000 | 32'(round), 6'(round)};
      automatic line_t second = {32'hF100_0000 | 32'(round), 6'(round)};
      @(negedge clk);
      wb_valid[0]    = 1'b1;
      wb_line[0]     = first;
      wb_acked[0]    = 1'b0;
      wb_ready_at[0] = cycle + 14;
      wb_ack_at[0]   = cycle + 14;
      wb_data[0]     = {16{$urandom}};
      wb_valid[1]    = 1'b1;
      wb_line[1]     = second;
      wb_acked[1]    = 1'b0;
      wb_ready_at[1] = cycle;
      wb_ack_at[1]   = cycle + 3 + round % 3;
      wb_data[1]     = {16{$urandom}};
      forced_line.push_back(first);
      forced_op.push_back(SnpInval);
      forced_line.push_back(second);
      forced_op.push_back(round % 2 == 0 ? SnpShared : SnpInval);
      drain_all(200);
    end
    victim_rate = 10;
    fill_rate = 20;
    clean_rate = 5;
    drain_rate = 20;
    evict_rate = 3;
    free_rate = 50;

    // read and write sets, commit cycles and tx loads
    dat_ready_rate = 70;
    starve_rate = 2;
    tx_rate = 20;
    resv_snoop_rate = 50;
    run_phase("transactional", Cycles / 4);
    tx_rate = 0;
    resv_snoop_rate = 40;

    directed_phase();

    // reset in the middle of traffic, with the credit return checked undisturbed
    issue_on = 1'b1;
    starve_rate = 10;
    repeat (300) @(posedge clk);
    starve_rate = 0;
    do_reset(3);
    repeat (Depth + 2) @(posedge clk);
    if (hn_credits != Depth) fail($sformatf("%0d snoop credits after reset", hn_credits));
    starve_rate = 5;
    run_phase("after reset", Cycles / 4);

    $display("snoops %0d, max outstanding %0d, max latency with credits %0d", snoops_total,
             max_outstanding, max_latency);
    $display("M shared %0d, M inval %0d, E shared %0d, E inval %0d, S shared %0d, S inval %0d",
             cov_m_shared, cov_m_inval, cov_e_shared, cov_e_inval, cov_s_shared, cov_s_inval);
    $display("write-back entries %0d", cov_wb_entries);
    $display(
        "write-back source %0d (queued behind a copy %0d), clean copy beside line %0d, absent %0d, d2 match %0d",
        cov_wb_src, cov_wb_queue, cov_clean_copy_hit, cov_absent, cov_d2_match);
    $display("w hit %0d, conflicts %0d, commit masked %0d, signature sharer %0d", cov_w_hit,
             cov_conflict, cov_commit_mask, cov_sig_shared);
    $display(
        "tx drain d1 %0d d2 %0d, d1 on M with data %0d, masked in the second cycle %0d, load match %0d",
        cov_d1_tx, cov_d2_tx, cov_d1_m_data, cov_gang_mask, cov_load_match);
    $display(
        "back to back %0d, starved cycles %0d, fills held by busy ways %0d, data stalls %0d, late responses %0d, acks %0d",
        cov_back_to_back, cov_starve_hold, cov_busy_block, cov_dat_stall, cov_rsp_late,
        cov_comp_acks);
    $display(
        "queued drain in s1 with the fill engine on its way: on E %0d, on M %0d, transactional %0d, on another way %0d",
        cov_resv_e, cov_resv_m, cov_resv_tx, cov_resv_beside);
    $display(
        "queued drain on E in s1 in the judging cycle of its way %0d (port busy %0d), in the invalidation cycle %0d",
        cov_resv_judge, cov_resv_judge_busy, cov_resv_inval);

    if (cov_m_shared < 20 || cov_m_inval < 20 || cov_e_shared < 20 || cov_e_inval < 20 ||
        cov_s_shared < 20 || cov_s_inval < 20 || cov_wb_src < 20 || cov_absent < 20 ||
        cov_d2_match < 20 || cov_w_hit < 5 || cov_conflict < 20 || cov_back_to_back < 100 ||
        cov_starve_hold < 100 || cov_busy_block < 5 || cov_dat_stall < 100 ||
        cov_clean_copy_hit < 5 || (SigBuild && cov_sig_shared < 5) || cov_wb_queue < 5 || cov_comp_acks < 100 || cov_commit_mask < 1 ||
        cov_d1_tx < 5 || cov_d2_tx < 5 || cov_d1_m_data < 1 || cov_gang_mask < 1 ||
        cov_load_match < 5 || cov_resv_e < 1 || cov_resv_m < 1 || cov_resv_tx < 1 ||
        cov_resv_beside < 1 || cov_resv_judge < 1 || cov_resv_judge_busy < 1 ||
        cov_resv_inval < 1) begin
      fail("a listed case was not reached");
    end

    if (errors != 0) $fatal(1, "TEST FAILED: tb_snoop, %0d errors", errors);
    if (Standalone) begin
      $display("TEST PASSED: tb_snoop");
      $finish;
    end else begin
      $display("tb_snoop: %s build passed", SigBuild ? string'("sig") : string'("base"));
      done = 1'b1;
    end
  end

  initial begin
    #50_000_000;
    $fatal(1, "TEST FAILED: tb_snoop, watchdog");
  end

endmodule
