module fv_snoop
  import adl_pkg::*;
#(
    parameter bit SigBuild = 1'b0,
    parameter int unsigned HomeRspDepth = 8,
    localparam adl_cfg_t Cfg = SigBuild ? AdlSigCfg : AdlBaseCfg,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries),
    localparam int unsigned Entries = Cfg.SnoopQueueEntries,
    localparam int unsigned EntryW = $clog2(Cfg.SnoopQueueEntries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    input logic         snp_valid_i,
    input adl_fab_snp_t snp_i,
    input logic         rsp_credit_i,
    input logic         watch_i,

    input adl_line_state_t [NumSets-1:0][NumWays-1:0] line_state_i,
    input logic            [NumWays-1:0]              snp_tag_hit_way_i,
    input logic                                       tag_starved_i,
    input logic            [RowBits-1:0]              snp_data_rdata_i,

    input logic                     dr_d1_valid_i,
    input logic [LineAddrWidth-1:0] dr_d1_line_i,
    input logic                     dr_d1_tx_i,
    input logic                     dr_d2_valid_i,
    input logic [LineAddrWidth-1:0] dr_d2_line_i,
    input logic                     dr_d2_tx_i,
    input logic                     ld_c1_tx_valid_i,
    input logic [LineAddrWidth-1:0] ld_c1_line_i,
    input logic                     ld_c2_tx_valid_i,
    input logic [LineAddrWidth-1:0] ld_c2_line_i,

    input logic                snp_wb_hit_i,
    input logic [   WbIdW-1:0] snp_wb_id_i,
    input logic                snp_mshr_hit_i,
    input logic [LineBits-1:0] snp_wb_rd_data_i,
    input logic                snp_wb_rd_ready_i,
    input logic                snp_dat_ready_i,
    input logic                comp_ack_valid_i,
    input logic [ MshrIdW-1:0] comp_ack_id_i,
    input logic [SetWidth-1:0] victim_set_i,
    input logic [ NumWays-1:0] fill_resv_ways_i,
    input logic                sig_hit_i,
    input logic                tx_commit_i,
    input logic                tx_gang_clear_i
);

  localparam int unsigned RspBound = 8;
  localparam int unsigned AgeW = 4;
  localparam int unsigned CreditW = 6;

  // unit under proof
  logic                                    snp_credit;
  logic                                    rsp_valid;
  adl_fab_rsp_t                            rsp;
  logic                                    snp_tag_req;
  logic         [            SetWidth-1:0] snp_tag_set;
  logic         [       LineAddrWidth-1:0] snp_tag_line;
  logic                                    snp_update_valid;
  logic         [            SetWidth-1:0] snp_update_set;
  logic         [            WayWidth-1:0] snp_update_way;
  adl_mesi_e                               snp_update_state;
  logic                                    snp_data_req;
  logic         [            WayWidth-1:0] snp_data_way;
  logic         [  DataMacroAddrWidth-1:0] snp_data_row;
  logic         [             NumWays-1:0] snp_resv_ways;
  logic                                    snp_s2_valid;
  logic         [            SetWidth-1:0] snp_s2_set;
  logic         [            WayWidth-1:0] snp_s2_way;
  logic                                    snp_s2_inval;
  logic                                    snp_miss_valid;
  logic         [       LineAddrWidth-1:0] snp_miss_line;
  logic         [               WbIdW-1:0] snp_wb_rd_id;
  logic         [Cfg.WriteBackEntries-1:0] snp_wb_hold;
  logic                                    snp_dat_valid;
  adl_fab_dat_t                            snp_dat;
  logic                                    comp_ack_ready;
  logic         [             NumWays-1:0] victim_busy_ways;
  logic                                  victim_busy_any;
  logic                                    conflict_valid;
  adl_cause_e                              conflict_cause;
  logic         [       LineAddrWidth-1:0] conflict_line;
  logic                                    conflict_pending;

  // set-indexed read of adl_tag
  logic            [SetWidth-1:0] snp_state_set;
  adl_line_state_t [ NumWays-1:0] snp_state;

  assign snp_state = line_state_i[snp_state_set];

  assign snp_tag_req = snp_valid_i;
  assign snp_tag_set = line_set(snp_i.addr);

  adl_snoop #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (link_up_i),
      .snp_valid_i       (snp_valid_i),
      .snp_i             (snp_i),
      .snp_credit_o      (snp_credit),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .rsp_credit_i      (rsp_credit_i),
      .snp_state_set_o   (snp_state_set),
      .snp_state_i       (snp_state),
      .snp_tag_line_o    (snp_tag_line),
      .snp_tag_hit_way_i (snp_tag_hit_way_i),
      .snp_update_valid_o(snp_update_valid),
      .snp_update_set_o  (snp_update_set),
      .snp_update_way_o  (snp_update_way),
      .snp_update_state_o(snp_update_state),
      .tag_starved_i     (tag_starved_i),
      .snp_data_req_o    (snp_data_req),
      .snp_data_way_o    (snp_data_way),
      .snp_data_row_o    (snp_data_row),
      .snp_data_rdata_i  (snp_data_rdata_i),
      .snp_resv_ways_o   (snp_resv_ways),
      .fill_resv_ways_i  (fill_resv_ways_i),
      .dr_d1_valid_i     (dr_d1_valid_i),
      .dr_d1_line_i      (dr_d1_line_i),
      .dr_d1_tx_i        (dr_d1_tx_i),
      .dr_q_valid_i      ({3'b000, dr_d2_valid_i}),
      .dr_q_line_i       ({{3 * LineAddrWidth{1'b0}}, dr_d2_line_i}),
      .dr_q_tx_i         ({3'b000, dr_d2_tx_i}),
      .ld_c1_tx_valid_i  (ld_c1_tx_valid_i),
      .ld_c1_line_i      (ld_c1_line_i),
      .ld_c2_tx_valid_i  (ld_c2_tx_valid_i),
      .ld_c2_line_i      (ld_c2_line_i),
      .snp_s2_valid_o    (snp_s2_valid),
      .snp_s2_set_o      (snp_s2_set),
      .snp_s2_way_o      (snp_s2_way),
      .snp_s2_inval_o    (snp_s2_inval),
      .snp_miss_valid_o  (snp_miss_valid),
      .snp_miss_line_o   (snp_miss_line),
      .snp_wb_hit_i      (snp_wb_hit_i),
      .snp_wb_id_i       (snp_wb_id_i),
      .snp_mshr_hit_i    (snp_mshr_hit_i),
      .snp_wb_rd_id_o    (snp_wb_rd_id),
      .snp_wb_rd_data_i  (snp_wb_rd_data_i),
      .snp_wb_rd_ready_i (snp_wb_rd_ready_i),
      .snp_wb_hold_o     (snp_wb_hold),
      .snp_dat_valid_o   (snp_dat_valid),
      .snp_dat_o         (snp_dat),
      .snp_dat_ready_i   (snp_dat_ready_i),
      .comp_ack_valid_i  (comp_ack_valid_i),
      .comp_ack_id_i     (comp_ack_id_i),
      .comp_ack_ready_o  (comp_ack_ready),
      .victim_set_i      (victim_set_i),
      .victim_busy_ways_o(victim_busy_ways),
      .victim_busy_any_o (victim_busy_any),
      .sig_hit_i         (sig_hit_i),
      .tx_commit_i       (tx_commit_i),
      .tx_gang_clear_i   (tx_gang_clear_i),
      .conflict_valid_o  (conflict_valid),
      .conflict_cause_o  (conflict_cause),
      .conflict_line_o   (conflict_line),
      .conflict_pending_o(conflict_pending)
  );

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  fv_assume u_reset_first (.cond_i(!first_q || !rst_ni));

  // link up stays up until the next reset
  logic link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up_i;
    end
  end

  fv_assume u_link_stays (.cond_i(!link_up_q || link_up_i));

  // cycles since link up, up to three
  logic [1:0] link_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_age_q <= '0;
    end else if (link_up_i && link_age_q != 2'd3) begin
      link_age_q <= link_age_q + 1'b1;
    end
  end

  // home node: snoops only with a snoop credit
  logic [CreditW-1:0] snp_credits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_credits_q <= '0;
    end else begin
      snp_credits_q <= snp_credits_q + CreditW'(snp_credit) - CreditW'(snp_valid_i);
    end
  end

  fv_assume u_snoop_credit (.cond_i(!snp_valid_i || snp_credits_q != '0));

  // Home node RSP credits: held by the block plus in flight. Credits are sent
  // only while link up holds, never beyond the home-node depth, and always
  // while two or fewer are out, so the block never waits for one.
  logic [CreditW-1:0] rsp_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_out_q <= '0;
    end else begin
      rsp_out_q <= rsp_out_q + CreditW'(rsp_credit_i) - CreditW'(rsp_valid);
    end
  end

  fv_assume u_rsp_credit_link (.cond_i(!rsp_credit_i || link_up_i));
  fv_assume u_rsp_credit_depth (.cond_i(!rsp_credit_i || rsp_out_q < CreditW'(HomeRspDepth)));
  fv_assume u_rsp_credit_ready (.cond_i(!link_up_i || rsp_out_q > CreditW'(2) || rsp_credit_i));

  // tag contract: one hit at most, and only on a valid line of the set read
  logic [NumWays-1:0] hit_valid;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      hit_valid[w] = !snp_tag_hit_way_i[w] || line_state_i[line_set(snp_tag_line)][w].mesi != MesiI;
    end
  end

  fv_assume u_tag_onehot (.cond_i((snp_tag_hit_way_i & (snp_tag_hit_way_i - 1'b1)) == '0));
  fv_assume u_tag_valid (.cond_i(&hit_valid));

  // The fill reservation is left free, so it may name several ways or none in any cycle.
  // The checks below need no contract on it.

  // miss contract: a completion ack is held with its id until taken
  logic               ack_wait_q;
  logic [MshrIdW-1:0] ack_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_wait_q <= 1'b0;
      ack_id_q   <= '0;
    end else begin
      ack_wait_q <= comp_ack_valid_i && !comp_ack_ready;
      ack_id_q   <= comp_ack_id_i;
    end
  end

  fv_assume u_ack_hold (.cond_i(!ack_wait_q || (comp_ack_valid_i && comp_ack_id_i == ack_id_q)));

  // one accepted snoop, picked by watch_i, is followed from acceptance to its
  // SNP_RSP and then until its id is used again
  logic                            watch_busy_q;
  logic                            watch_done_q;
  logic        [ SnoopIdWidth-1:0] watch_id_q;
  adl_snp_op_e                     watch_op_q;
  logic        [     SetWidth-1:0] watch_set_q;
  logic        [         AgeW-1:0] watch_age_q;
  logic                            watch_hit_q;
  logic        [     WayWidth-1:0] watch_way_q;
  logic        [       EntryW-1:0] watch_entry_q;
  logic        [LineAddrWidth-1:0] watch_line_q;
  logic                            watch_req_tx_q;
  logic                            watch_conflict_q;
  logic                            watch_w_line_q;
  logic                            watch_data_q;
  logic                            watch_fill_q;
  logic                            watch_start;
  logic                            watch_rsp;
  logic                            watch_reuse;
  logic        [     WayWidth-1:0] hit_way;

  assign watch_start = snp_valid_i && watch_i && !watch_busy_q;
  assign watch_rsp   = watch_busy_q && rsp_valid && rsp.op == RspSnoop && rsp.id == watch_id_q;
  assign watch_reuse = snp_valid_i && snp_i.id == watch_id_q;

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < NumWays; w++) begin
      if (snp_tag_hit_way_i[w]) begin
        hit_way = WayWidth'(w);
      end
    end
  end

  // Conflict of the watched snoop in its S1 cycle, from the rules of the
  // interface: SNP_INVAL on R, any snoop on W, SNP_INVAL on a signature hit,
  // with transactional loads in C1 and C2 as R and transactional drains in D1
  // and D2 as W, and nothing from the first commit cycle on. While the fill
  // engine holds the hit way, the queued drain in D2 makes the line neither M
  // nor W.
  adl_line_state_t s1_hit_state;
  logic            s1_sets_seen;
  logic            s1_fill_way;
  logic            s1_queued;
  logic            s1_r_expected;
  logic            s1_w_line_expected;
  logic            s1_w_expected;
  logic            s1_conflict_expected;
  logic            s1_data_expected;

  always_comb begin
    s1_hit_state = '0;
    for (int w = 0; w < NumWays; w++) begin
      if (snp_tag_hit_way_i[w]) begin
        s1_hit_state = line_state_i[line_set(watch_line_q)][w];
      end
    end
  end

  assign s1_sets_seen = !tx_commit_i && !tx_gang_clear_i;
  assign s1_fill_way = |(snp_tag_hit_way_i & fill_resv_ways_i);
  assign s1_queued = dr_d2_valid_i && dr_d2_line_i == watch_line_q && !s1_fill_way;
  assign s1_r_expected = (|snp_tag_hit_way_i && s1_hit_state.r) ||
                         (ld_c1_tx_valid_i && ld_c1_line_i == watch_line_q) ||
                         (ld_c2_tx_valid_i && ld_c2_line_i == watch_line_q) ||
                         (SigBuild && sig_hit_i);
  assign s1_w_line_expected = s1_sets_seen && |snp_tag_hit_way_i &&
                              (s1_hit_state.w || (s1_queued && dr_d2_tx_i));
  assign s1_w_expected = s1_w_line_expected ||
                         (|snp_tag_hit_way_i && dr_d1_valid_i && dr_d1_tx_i &&
                          dr_d1_line_i == watch_line_q);
  assign s1_conflict_expected = s1_sets_seen &&
                                (s1_w_expected || (watch_op_q == SnpInval && s1_r_expected));

  // data goes with the response for a line held M or with a queued drain, unless the
  // line is in the write set, and for a miss on a write-back entry
  assign s1_data_expected = |snp_tag_hit_way_i ?
                            (s1_hit_state.mesi == MesiM || s1_queued) && !s1_w_line_expected :
                            snp_wb_hit_i;

  // snoop ids in use, as the home node sees them
  logic [2**SnoopIdWidth-1:0] ids_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ids_busy_q <= '0;
    end else begin
      for (int i = 0; i < 2 ** SnoopIdWidth; i++) begin
        if (snp_valid_i && snp_i.id == SnoopIdWidth'(i)) begin
          ids_busy_q[i] <= 1'b1;
        end else if (rsp_valid && rsp.op == RspSnoop && rsp.id == SnoopIdWidth'(i)) begin
          ids_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  fv_assume u_id_unique (.cond_i(!snp_valid_i || !ids_busy_q[snp_i.id]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_busy_q <= 1'b0;
      watch_done_q <= 1'b0;
      watch_id_q <= '0;
      watch_op_q <= SnpShared;
      watch_set_q <= '0;
      watch_age_q <= '0;
      watch_hit_q <= 1'b0;
      watch_way_q <= '0;
      watch_entry_q <= '0;
      watch_line_q <= '0;
      watch_req_tx_q <= 1'b0;
      watch_conflict_q <= 1'b0;
      watch_w_line_q <= 1'b0;
      watch_data_q <= 1'b0;
      watch_fill_q <= 1'b0;
    end else begin
      if (watch_start) begin
        watch_busy_q <= 1'b1;
        watch_done_q <= 1'b0;
        watch_id_q <= snp_i.id;
        watch_op_q <= snp_i.op;
        watch_set_q <= line_set(snp_i.addr);
        watch_age_q <= AgeW'(1);
        watch_hit_q <= 1'b0;
        watch_entry_q <= u_dut.alloc_entry;
        watch_line_q <= snp_i.addr;
        watch_req_tx_q <= snp_i.req_tx;
        watch_conflict_q <= 1'b0;
        watch_w_line_q <= 1'b0;
        watch_data_q <= 1'b0;
        watch_fill_q <= 1'b0;
      end else if (watch_busy_q) begin
        if (watch_age_q != '1) begin
          watch_age_q <= watch_age_q + 1'b1;
        end
        if (watch_age_q == AgeW'(1)) begin
          watch_hit_q <= |snp_tag_hit_way_i;
          watch_way_q <= hit_way;
          watch_conflict_q <= s1_conflict_expected;
          watch_w_line_q <= s1_w_line_expected;
          watch_data_q <= s1_data_expected;
          watch_fill_q <= s1_hit_state.mesi == MesiE && s1_fill_way && dr_d2_valid_i &&
                          dr_d2_line_i == watch_line_q;
        end
        if (watch_rsp) begin
          watch_busy_q <= 1'b0;
          watch_done_q <= 1'b1;
        end
      end else if (watch_done_q && watch_reuse) begin
        watch_done_q <= 1'b0;
      end
    end
  end

  // the response leaves at most RspBound cycles after acceptance
  fv_assert p_rsp_bound (
      .rst_ni(rst_ni),
      .cond_i(!(watch_busy_q && watch_age_q >= AgeW'(RspBound) && !watch_rsp))
  );

  // one response per snoop
  fv_assert p_rsp_once (
      .rst_ni(rst_ni),
      .cond_i(!(watch_done_q && rsp_valid && rsp.op == RspSnoop && rsp.id == watch_id_q))
  );

  // SNP_INVAL is answered invalid
  fv_assert p_inval_rsp_invalid (
      .rst_ni(rst_ni),
      .cond_i(!(watch_rsp && watch_op_q == SnpInval) || rsp.state == MesiI)
  );

  // SNP_INVAL that hits a line sends the line to I in the next cycle
  fv_assert p_inval_update (
      .rst_ni(rst_ni),
      .cond_i(!(watch_busy_q && watch_age_q == AgeW'(2) && watch_op_q == SnpInval &&
                watch_hit_q) ||
              (snp_update_valid && snp_update_state == MesiI &&
               snp_update_set == watch_set_q && snp_update_way == watch_way_q))
  );

  // the conflict reaches adl_txc two cycles after acceptance, with its cause and line
  fv_assert p_conflict_time (
      .rst_ni(rst_ni),
      .cond_i(!(watch_busy_q && watch_age_q == AgeW'(2)) ||
              (conflict_valid == watch_conflict_q &&
               (!watch_conflict_q ||
                (conflict_line == watch_line_q &&
                 conflict_cause == (watch_req_tx_q ? CauseConflict : CauseNontxConflict)))))
  );

  // conflict_pending covers a conflict on the state flops or the signature in
  // S1 and every conflict in S2
  fv_assert p_conflict_pending (
      .rst_ni(rst_ni),
      .cond_i(!(watch_busy_q && watch_age_q == AgeW'(1) && s1_sets_seen &&
                |snp_tag_hit_way_i && (s1_hit_state.w ||
                                       (watch_op_q == SnpInval && s1_hit_state.r))) &&
              !(watch_busy_q && watch_age_q == AgeW'(2) && watch_conflict_q) ||
              conflict_pending)
  );

  // a line of the write set is answered invalid without data
  fv_assert p_write_set_rsp (
      .rst_ni(rst_ni),
      .cond_i(!(watch_rsp && watch_w_line_q) || (rsp.state == MesiI && !rsp.data))
  );

  // the response carries data for a line held M, or with a queued drain while the fill
  // engine does not hold the hit way, outside the write set, and for a write-back hit
  fv_assert p_rsp_data (
      .rst_ni(rst_ni),
      .cond_i(!watch_rsp || rsp.data == watch_data_q)
  );

  // the reserved ways are those of the data read of the same cycle
  fv_assert p_resv_read (
      .rst_ni(rst_ni),
      .cond_i(snp_resv_ways == (snp_data_req ? NumWays'(1) << snp_data_way : '0))
  );

  // reachability of the cases above
  fv_cover c_inval_hit_answered (
      .rst_ni(rst_ni),
      .cond_i(watch_rsp && watch_op_q == SnpInval && watch_hit_q)
  );

  fv_cover c_answer_with_data (
      .rst_ni(rst_ni),
      .cond_i(watch_rsp && rsp.data && u_dut.busy_q == '1)
  );

  fv_cover c_conflict_write_set (
      .rst_ni(rst_ni),
      .cond_i(watch_rsp && watch_w_line_q)
  );

  fv_cover c_conflict_read_set (
      .rst_ni(rst_ni),
      .cond_i(watch_busy_q && watch_age_q == AgeW'(2) && conflict_valid && !watch_w_line_q)
  );

  // a queued drain of the hit line in S1 while the fill engine holds the hit way, and the
  // response of such a snoop on a line held E
  fv_cover c_fill_queued_drain (
      .rst_ni(rst_ni),
      .cond_i(watch_busy_q && watch_age_q == AgeW'(1) && s1_fill_way && dr_d2_valid_i &&
              dr_d2_line_i == watch_line_q)
  );

  fv_cover c_fill_queued_drain_e (
      .rst_ni(rst_ni),
      .cond_i(watch_rsp && watch_fill_q && watch_op_q == SnpShared)
  );

  fv_cover c_ack_behind_snoop (
      .rst_ni(rst_ni),
      .cond_i(watch_rsp && comp_ack_valid_i && !comp_ack_ready)
  );

  // Lemmas for the induction. They tie the harness counters to the unit and
  // follow the watched snoop through its entry: s1 one cycle after
  // acceptance, response pending after two and on the wire after three.
  logic [Entries-1:0] live;
  logic [Entries-1:0] unknown_id;
  logic [Entries-1:0][Entries-1:0] shared_id;
  logic [2:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int e = 0; e < Entries; e++) begin
      live[e] = u_dut.busy_q[e] && !u_dut.rsp_done_q[e];
      unknown_id[e] = live[e] && !ids_busy_q[u_dut.snoop_id_q[e]];
      busy_count += 3'(u_dut.busy_q[e]);
    end
    for (int e = 0; e < Entries; e++) begin
      for (int j = 0; j < Entries; j++) begin
        shared_id[e][j] = e != j && live[e] && live[j] &&
                          u_dut.snoop_id_q[e] == u_dut.snoop_id_q[j];
      end
    end
  end

  fv_assert l_rsp_credits (
      .rst_ni(rst_ni),
      .cond_i(rsp_out_q == u_dut.rsp_credit_q + CreditW'(rsp_valid))
  );

  fv_assert l_rsp_credits_ready (
      .rst_ni(rst_ni),
      .cond_i(link_age_q != 2'd3 || rsp_out_q >= CreditW'(2))
  );

  fv_assert l_snoop_credits (
      .rst_ni(rst_ni),
      .cond_i(CreditW'(u_dut.owed_q) + CreditW'(u_dut.credit_q) + snp_credits_q +
              CreditW'(busy_count) == CreditW'(Entries) &&
              snp_credits_q <= CreditW'(Entries) && CreditW'(u_dut.owed_q) <= CreditW'(Entries))
  );

  fv_assert l_link_age (
      .rst_ni(rst_ni),
      .cond_i((link_age_q != '0) == link_up_q)
  );

  fv_assert l_link_before_snoop (
      .rst_ni(rst_ni),
      .cond_i((snp_credits_q == '0 && !u_dut.credit_q && u_dut.busy_q == '0) || link_age_q != '0)
  );

  fv_assert l_s1_after_link (
      .rst_ni(rst_ni),
      .cond_i(!u_dut.s1_valid_q || link_age_q >= 2'd2)
  );

  fv_assert l_pend_after_link (
      .rst_ni(rst_ni),
      .cond_i(u_dut.rsp_pend_q == '0 || link_age_q == 2'd3)
  );

  fv_assert l_pend_busy (
      .rst_ni(rst_ni),
      .cond_i((u_dut.rsp_pend_q & ~(u_dut.busy_q & ~u_dut.rsp_done_q)) == '0)
  );

  fv_assert l_s1_entry (
      .rst_ni(rst_ni),
      .cond_i(!u_dut.s1_valid_q ||
              (live[u_dut.s1_entry_q] && !u_dut.rsp_pend_q[u_dut.s1_entry_q] &&
               !(rsp_valid && u_dut.rsp_snoop_q && u_dut.rsp_entry_q == u_dut.s1_entry_q)))
  );

  fv_assert l_pend_one (
      .rst_ni(rst_ni),
      .cond_i((u_dut.rsp_pend_q & (u_dut.rsp_pend_q - 1'b1)) == '0)
  );

  fv_assert l_ids_known (
      .rst_ni(rst_ni),
      .cond_i(unknown_id == '0)
  );

  fv_assert l_ids_distinct (
      .rst_ni(rst_ni),
      .cond_i(shared_id == '0)
  );

  fv_assert l_wire_entry (
      .rst_ni(rst_ni),
      .cond_i(!(rsp_valid && u_dut.rsp_snoop_q) ||
              (live[u_dut.rsp_entry_q] && !u_dut.rsp_pend_q[u_dut.rsp_entry_q] &&
               rsp.op == RspSnoop &&
               rsp.id == u_dut.snoop_id_q[u_dut.rsp_entry_q]))
  );

  fv_assert l_watch_done (
      .rst_ni(rst_ni),
      .cond_i(!watch_done_q || !ids_busy_q[watch_id_q])
  );

  fv_assert l_watch_live (
      .rst_ni(rst_ni),
      .cond_i(!watch_busy_q ||
              (live[watch_entry_q] && u_dut.snoop_id_q[watch_entry_q] == watch_id_q &&
               ids_busy_q[watch_id_q] && watch_age_q >= AgeW'(1) && watch_age_q <= AgeW'(3)))
  );

  fv_assert l_watch_s1 (
      .rst_ni(rst_ni),
      .cond_i(!(watch_busy_q && watch_age_q == AgeW'(1)) ||
              (u_dut.s1_valid_q && u_dut.s1_entry_q == watch_entry_q &&
               line_set(
          u_dut.s1_line_q
      ) == watch_set_q && u_dut.s1_op_q == watch_op_q && !u_dut.rsp_pend_q[watch_entry_q]))
  );

  fv_assert l_watch_s2 (
      .rst_ni(rst_ni),
      .cond_i(!(watch_busy_q && watch_age_q == AgeW'(2)) ||
              (u_dut.rsp_pend_q[watch_entry_q] &&
               (watch_op_q != SnpInval || u_dut.rsp_state_q[watch_entry_q] == MesiI)))
  );

  fv_assert l_watch_wire (
      .rst_ni(rst_ni),
      .cond_i(!(watch_busy_q && watch_age_q == AgeW'(3)) ||
              (rsp_valid && u_dut.rsp_snoop_q && u_dut.rsp_entry_q == watch_entry_q))
  );

endmodule
