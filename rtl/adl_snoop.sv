module adl_snoop
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type fab_snp_t = adl_fab_snp_t,
    parameter type fab_rsp_t = adl_fab_rsp_t,
    parameter type fab_dat_t = adl_fab_dat_t,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries)
) (
    input logic clk_i,
    // the assertions read the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic link_up_i,

    // fabric snoops in
    input  logic     snp_valid_i,
    input  fab_snp_t snp_i,
    output logic     snp_credit_o,

    // fabric responses out
    output logic     rsp_valid_o,
    output fab_rsp_t rsp_o,
    input  logic     rsp_credit_i,

    // line state of the s1 set and tag copy 1
    output logic            [     SetWidth-1:0] snp_state_set_o,
    input  adl_line_state_t [      NumWays-1:0] snp_state_i,
    output logic            [LineAddrWidth-1:0] snp_tag_line_o,
    input  logic            [      NumWays-1:0] snp_tag_hit_way_i,
    output logic                                snp_update_valid_o,
    output logic            [     SetWidth-1:0] snp_update_set_o,
    output logic            [     WayWidth-1:0] snp_update_way_o,
    output adl_mesi_e                           snp_update_state_o,
    input  logic                                tag_starved_i,

    // data array
    output logic                          snp_data_req_o,
    output logic [          WayWidth-1:0] snp_data_way_o,
    output logic [DataMacroAddrWidth-1:0] snp_data_row_o,
    input  logic [           RowBits-1:0] snp_data_rdata_i,
    output logic [           NumWays-1:0] snp_resv_ways_o,
    input  logic [           NumWays-1:0] fill_resv_ways_i,

    // pipe
    input  logic                     dr_d1_valid_i,
    input  logic [LineAddrWidth-1:0] dr_d1_line_i,
    input  logic                     dr_d1_tx_i,
    input  logic [3:0]                    dr_q_valid_i,
    input  logic [3:0][LineAddrWidth-1:0] dr_q_line_i,
    input  logic [3:0]                    dr_q_tx_i,
    input  logic                     ld_c1_tx_valid_i,
    input  logic [LineAddrWidth-1:0] ld_c1_line_i,
    input  logic                     ld_c2_tx_valid_i,
    input  logic [LineAddrWidth-1:0] ld_c2_line_i,
    output logic                     snp_s2_valid_o,
    output logic [     SetWidth-1:0] snp_s2_set_o,
    output logic [     WayWidth-1:0] snp_s2_way_o,
    output logic                     snp_s2_inval_o,

    // miss unit
    output logic                                snp_miss_valid_o,
    output logic     [       LineAddrWidth-1:0] snp_miss_line_o,
    input  logic                                snp_wb_hit_i,
    input  logic     [               WbIdW-1:0] snp_wb_id_i,
    input  logic                                snp_mshr_hit_i,
    output logic     [               WbIdW-1:0] snp_wb_rd_id_o,
    input  logic     [            LineBits-1:0] snp_wb_rd_data_i,
    input  logic                                snp_wb_rd_ready_i,
    output logic     [Cfg.WriteBackEntries-1:0] snp_wb_hold_o,
    output logic                                snp_dat_valid_o,
    output fab_dat_t                            snp_dat_o,
    input  logic                                snp_dat_ready_i,
    input  logic                                comp_ack_valid_i,
    input  logic     [             MshrIdW-1:0] comp_ack_id_i,
    output logic                                comp_ack_ready_o,
    input  logic     [            SetWidth-1:0] victim_set_i,
    output logic     [             NumWays-1:0] victim_busy_ways_o,
    output logic                                victim_busy_any_o,

    // signature, probed with the accept and answered in s1
    input  logic                     sig_hit_i,

    // transaction control
    input  logic                           tx_commit_i,
    input  logic                           tx_gang_clear_i,
    output logic                           conflict_valid_o,
    output adl_cause_e                     conflict_cause_o,
    output logic       [LineAddrWidth-1:0] conflict_line_o,
    output logic                           conflict_pending_o
);

  localparam int unsigned Entries = Cfg.SnoopQueueEntries;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned OwedW = $clog2(Entries + 1);
  localparam int unsigned RspCreditW = 6;
  localparam int unsigned RspBound = 8;
  localparam int unsigned AgeW = $clog2(RspBound + 1);

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [EntryW-1:0] entry_idx_t;

  function automatic entry_mask_t oldest(input entry_mask_t pending,
                                         input entry_mask_t [Entries-1:0] older);
    entry_mask_t pick;
    for (int unsigned e = 0; e < Entries; e++) begin
      pick[e] = pending[e];
      for (int unsigned j = 0; j < Entries; j++) begin
        if (j != e && pending[j] && older[j][e]) begin
          pick[e] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  function automatic entry_idx_t entry_index(input entry_mask_t onehot);
    entry_idx_t index;
    index = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (onehot[e]) begin
        index |= entry_idx_t'(e);
      end
    end
    return index;
  endfunction

  function automatic logic [WayWidth-1:0] way_index(input logic [NumWays-1:0] onehot);
    logic [WayWidth-1:0] index;
    index = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (onehot[w]) begin
        index |= WayWidth'(w);
      end
    end
    return index;
  endfunction

  // snoop entries, held from acceptance until the response and data are out
  entry_mask_t                                              busy_q;
  entry_mask_t [Entries-1:0]                                older_q;
  logic        [Entries-1:0][SnoopIdWidth-1:0]              snoop_id_q;
  entry_mask_t                                              rsp_pend_q;
  entry_mask_t                                              rsp_done_q;
  adl_mesi_e   [Entries-1:0]                                rsp_state_q;
  entry_mask_t                                              rsp_data_q;
  entry_mask_t                                              line_rd_q;
  logic        [Entries-1:0][    SetWidth-1:0]              rd_set_q;
  logic        [Entries-1:0][    WayWidth-1:0]              rd_way_q;
  entry_mask_t                                              wb_rd_q;
  logic        [Entries-1:0][       WbIdW-1:0]              wb_id_q;
  entry_mask_t                                              dat_pend_q;
  entry_mask_t                                              data_full_q;
  logic        [Entries-1:0][ RowsPerLine-1:0][RowBits-1:0] data_buf_q;

  // s0: accept into a free entry and read tag copy 1
  entry_mask_t                                              alloc_mask;
  entry_idx_t                                               alloc_entry;

  always_comb begin
    alloc_mask = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (!busy_q[e] && alloc_mask == '0) begin
        alloc_mask[e] = snp_valid_i;
      end
    end
  end

  assign alloc_entry   = entry_index(alloc_mask);

  // s1 registers
  logic                            s1_valid_q;
  entry_idx_t                      s1_entry_q;
  logic        [LineAddrWidth-1:0] s1_line_q;
  adl_snp_op_e                     s1_op_q;
  logic                            s1_req_tx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_entry_q  <= '0;
      s1_line_q   <= '0;
      s1_op_q     <= SnpShared;
      s1_req_tx_q <= 1'b0;
    end else begin
      s1_valid_q <= snp_valid_i;
      if (snp_valid_i) begin
        s1_entry_q  <= alloc_entry;
        s1_line_q   <= snp_i.addr;
        s1_op_q     <= snp_i.op;
        s1_req_tx_q <= snp_i.req_tx;
      end
    end
  end

  assign snp_tag_line_o   = s1_line_q;
  assign snp_miss_valid_o = s1_valid_q;
  assign snp_miss_line_o  = s1_line_q;

  // s1: compare, matches and outcome
  logic                           s1_hit;
  logic            [WayWidth-1:0] s1_way;
  logic            [SetWidth-1:0] s1_set;
  adl_line_state_t                s1_state;
  adl_mesi_e                      s1_mesi;
  logic                           s1_inval;
  logic                           s1_d1_match;
  logic                           s1_fill_way;
  logic                           s1_q_line;
  logic                           s1_q_tx_line;
  logic                           s1_q_match;
  logic                           s1_q_tx_match;
  logic                           s1_load_match;
  logic                           s1_sets_clear;
  logic                           s1_w_line;
  logic                           s1_r_raw;
  logic                           s1_w_raw;
  logic                           s1_sig_raw;
  logic                           s1_w;
  logic                           s1_sig;
  logic                           s1_conflict_raw;
  logic                           s1_conflict_held;
  logic                           s1_conflict;
  adl_mesi_e                      s1_new_state;
  logic                           s1_update;
  logic                           s1_line_data;
  logic                           s1_wb_data;

  assign s1_set = line_set(s1_line_q);
  assign snp_state_set_o = s1_set;
  assign s1_hit = |snp_tag_hit_way_i;
  assign s1_way = way_index(snp_tag_hit_way_i);

  always_comb begin
    s1_state = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (snp_tag_hit_way_i[w]) begin
        s1_state |= snp_state_i[w];
      end
    end
  end

  // A queued drain of the line may write it in this cycle, so the line is
  // taken as M and its data follows, and S2 cancels the drain after that.
  // No queued write issues on a way that the fill engine holds, and the fill
  // engine writes the new line's first row into a clean victim's way while
  // it holds it, so the queue is not matched then.
  always_comb begin
    s1_q_line = 1'b0;
    s1_q_tx_line = 1'b0;
    for (int unsigned s = 0; s < 4; s++) begin
      if (dr_q_valid_i[s] && dr_q_line_i[s] == s1_line_q) begin
        s1_q_line = 1'b1;
        s1_q_tx_line = s1_q_tx_line | dr_q_tx_i[s];
      end
    end
  end

  assign s1_fill_way   = |(snp_tag_hit_way_i & fill_resv_ways_i);
  assign s1_q_match    = s1_q_line && !s1_fill_way;
  assign s1_q_tx_match = s1_q_tx_line && !s1_fill_way;

  assign s1_d1_match = dr_d1_valid_i && dr_d1_line_i == s1_line_q;
  assign s1_mesi = s1_q_match ? MesiM : s1_state.mesi;
  assign s1_inval = s1_op_q == SnpInval;

  // read and write sets, with transactional loads in c1 and c2 as R and
  // transactional drains in d1 and d2 as W
  assign s1_load_match = (ld_c1_tx_valid_i && ld_c1_line_i == s1_line_q) ||
                         (ld_c2_tx_valid_i && ld_c2_line_i == s1_line_q);
  assign s1_w_line = s1_hit && (s1_state.w || s1_q_tx_match);
  assign s1_r_raw = (s1_hit && s1_state.r) || s1_load_match;
  assign s1_w_raw = s1_w_line || (s1_hit && s1_d1_match && dr_d1_tx_i);
  assign s1_sig_raw = Cfg.SigEnable && sig_hit_i;
  assign s1_conflict_raw = s1_valid_q && (s1_w_raw || (s1_inval && (s1_r_raw || s1_sig_raw)));

  // The pending flag reads only the state flops and the signature. A match
  // with a load or drain in the pipe is left out, because that access holds
  // the commit back by itself, and because the drain match would close a loop
  // through the drain's write grant, victim choice and tx_commit. The flag
  // leaves for adl_txc in the cycle in which the line state arrives, so the
  // state bits of each way enter last, after the hit way and the op.
  logic [NumWays-1:0] s1_hit_valid;
  logic [NumWays-1:0] s1_hit_inval;
  logic [NumWays-1:0] s1_held_way;

  assign s1_hit_valid = s1_valid_q ? snp_tag_hit_way_i : '0;
  assign s1_hit_inval = s1_inval ? s1_hit_valid : '0;

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      s1_held_way[w] = (s1_hit_valid[w] && snp_state_i[w].w) ||
                       (s1_hit_inval[w] && snp_state_i[w].r);
    end
  end

  assign s1_conflict_held = |s1_held_way || (s1_valid_q && s1_inval && s1_sig_raw);

  // From the first commit cycle on the transaction is ordered ahead of this
  // snoop, so the sets and the signature count as clear until they clear.
  assign s1_sets_clear = tx_commit_i || tx_gang_clear_i;
  assign s1_w = s1_w_raw && !s1_sets_clear;
  assign s1_sig = s1_sig_raw && !s1_sets_clear;
  assign s1_conflict = s1_conflict_raw && !s1_sets_clear;

  always_comb begin
    s1_new_state = MesiI;
    s1_line_data = 1'b0;
    s1_wb_data   = 1'b0;
    if (s1_hit) begin
      if (s1_w) begin
        // The home node holds the value from before the transaction. An M
        // line matched only by a drain in d1 still holds committed data
        // (its clean copy is not acknowledged), so that data goes along.
        s1_new_state = MesiI;
        s1_line_data = s1_mesi == MesiM && !s1_w_line;
      end else begin
        s1_new_state = s1_inval ? MesiI : MesiS;
        s1_line_data = s1_mesi == MesiM;
      end
    end else begin
      // an evicted read-set line stays a sharer, so later writes by others still snoop it
      s1_new_state = !s1_inval && s1_sig ? MesiS : MesiI;
      s1_wb_data   = snp_wb_hit_i;
    end
  end

  assign s1_update = s1_valid_q && s1_hit && s1_new_state < s1_mesi;

  // s2 registers
  logic                           s2_valid_q;
  logic                           s2_update_q;
  logic       [     SetWidth-1:0] s2_set_q;
  logic       [     WayWidth-1:0] s2_way_q;
  adl_mesi_e                      s2_state_q;
  logic                           s2_conflict_q;
  adl_cause_e                     s2_cause_q;
  logic       [LineAddrWidth-1:0] conflict_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q      <= 1'b0;
      s2_update_q     <= 1'b0;
      s2_set_q        <= '0;
      s2_way_q        <= '0;
      s2_state_q      <= MesiI;
      s2_conflict_q   <= 1'b0;
      s2_cause_q      <= CauseNone;
      conflict_line_q <= '0;
    end else begin
      s2_valid_q    <= s1_valid_q;
      s2_update_q   <= s1_update;
      s2_conflict_q <= s1_conflict;
      if (s1_valid_q) begin
        s2_set_q   <= s1_set;
        s2_way_q   <= s1_way;
        s2_state_q <= s1_new_state;
        s2_cause_q <= s1_req_tx_q ? CauseConflict : CauseNontxConflict;
      end
      if (s1_conflict) begin
        conflict_line_q <= s1_line_q;
      end
    end
  end

  // s2: state change and conflict
  assign snp_update_valid_o = s2_update_q;
  assign snp_update_set_o   = s2_set_q;
  assign snp_update_way_o   = s2_way_q;
  assign snp_update_state_o = s2_state_q;
  assign snp_s2_valid_o     = s2_update_q;
  assign snp_s2_set_o       = s2_set_q;
  assign snp_s2_way_o       = s2_way_q;
  assign snp_s2_inval_o     = s2_update_q && (s2_state_q == MesiI);

  assign conflict_valid_o   = s2_conflict_q;
  assign conflict_cause_o   = s2_cause_q;
  assign conflict_line_o    = conflict_line_q;
  assign conflict_pending_o = s1_conflict_held || s2_conflict_q;

  // responses in acceptance order, snoops ahead of completion acks
  entry_mask_t                  rsp_pick;
  entry_idx_t                   rsp_entry;
  logic                         rsp_credit_ok;
  logic                         send_snoop;
  logic                         send_ack;
  logic        [RspCreditW-1:0] rsp_credit_q;
  logic                         rsp_snoop_q;
  entry_idx_t                   rsp_entry_q;
  fab_rsp_t                     rsp_d;

  assign rsp_pick         = oldest(rsp_pend_q, older_q);
  assign rsp_entry        = entry_index(rsp_pick);
  assign rsp_credit_ok    = rsp_credit_q != '0;
  assign send_snoop       = rsp_credit_ok && |rsp_pend_q;
  assign comp_ack_ready_o = rsp_credit_ok && ~|rsp_pend_q;
  assign send_ack         = comp_ack_valid_i && comp_ack_ready_o;

  always_comb begin
    rsp_d       = '0;
    rsp_d.state = MesiI;
    if (send_snoop) begin
      rsp_d.op    = RspSnoop;
      rsp_d.id    = snoop_id_q[rsp_entry];
      rsp_d.state = rsp_state_q[rsp_entry];
      rsp_d.data  = rsp_data_q[rsp_entry];
    end else begin
      rsp_d.op = RspCompAck;
      rsp_d.id = TxnIdWidth'(comp_ack_id_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o  <= 1'b0;
      rsp_o        <= '0;
      rsp_snoop_q  <= 1'b0;
      rsp_entry_q  <= '0;
      rsp_credit_q <= '0;
    end else begin
      rsp_valid_o <= send_snoop || send_ack;
      rsp_snoop_q <= send_snoop;
      rsp_credit_q <= rsp_credit_q + RspCreditW'(rsp_credit_i) - RspCreditW'(send_snoop || send_ack);
      if (send_snoop || send_ack) begin
        rsp_o       <= rsp_d;
        rsp_entry_q <= rsp_entry;
      end
    end
  end

  // line reads from the data array, one entry at a time, four rows each
  // The read of the next cycle is chosen here and registered, so the way and row leave
  // from flops and the other units can reserve the way from them.
  entry_mask_t                   line_pick;
  entry_mask_t                   line_next;
  entry_mask_t                   line_oldest;
  entry_idx_t                    line_entry;
  logic                          line_last;
  logic                          rd_req_d;
  entry_idx_t                    rd_entry_d;
  logic        [   WayWidth-1:0] rd_way_d;
  logic        [   SetWidth-1:0] rd_set_d;
  logic                          rd_req_q;
  entry_idx_t                    rd_entry_q;
  logic        [   WayWidth-1:0] rd_way_out_q;
  logic        [   SetWidth-1:0] rd_set_out_q;
  logic        [RowSelWidth-1:0] rd_row_q;
  logic        [    NumWays-1:0] resv_q;
  logic                          ret_valid_q;
  entry_idx_t                    ret_entry_q;
  logic        [RowSelWidth-1:0] ret_row_q;

  // line_pick is the entry read in this cycle
  assign line_last      = rd_row_q == RowSelWidth'(RowsPerLine - 1);

  always_comb begin
    line_pick = '0;
    line_pick[rd_entry_q] = snp_data_req_o;
    line_next = line_rd_q & ~(line_last ? line_pick : '0);
    if (s1_valid_q && s1_line_data) begin
      line_next[s1_entry_q] = 1'b1;
    end
  end

  assign line_oldest = oldest(line_next, older_q);
  assign line_entry  = entry_index(line_oldest);

  always_comb begin
    rd_req_d   = rd_req_q;
    rd_entry_d = rd_entry_q;
    rd_way_d   = rd_way_out_q;
    rd_set_d   = rd_set_out_q;
    if (!rd_req_q || line_last) begin
      rd_req_d   = |line_next;
      rd_entry_d = line_entry;
      if (s1_valid_q && s1_line_data && line_entry == s1_entry_q) begin
        rd_way_d = s1_way;
        rd_set_d = s1_set;
      end else begin
        rd_way_d = rd_way_q[line_entry];
        rd_set_d = rd_set_q[line_entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_q     <= 1'b0;
      rd_entry_q   <= '0;
      rd_way_out_q <= '0;
      rd_set_out_q <= '0;
      rd_row_q     <= '0;
      resv_q       <= '0;
      ret_valid_q  <= 1'b0;
      ret_entry_q  <= '0;
      ret_row_q    <= '0;
    end else begin
      rd_req_q     <= rd_req_d;
      rd_entry_q   <= rd_entry_d;
      rd_way_out_q <= rd_way_d;
      rd_set_out_q <= rd_set_d;
      resv_q       <= rd_req_d ? NumWays'(1) << rd_way_d : '0;
      ret_valid_q  <= rd_req_q;
      // the row counter is back at 0 after the last row of a line
      if (snp_data_req_o) begin
        rd_row_q    <= line_last ? '0 : rd_row_q + 1'b1;
        ret_entry_q <= rd_entry_q;
        ret_row_q   <= rd_row_q;
      end
    end
  end

  assign snp_data_req_o  = rd_req_q;
  assign snp_data_way_o  = rd_way_out_q;
  assign snp_data_row_o  = {rd_set_out_q, rd_row_q};
  assign snp_resv_ways_o = resv_q;

  // The busy ways leave from a flop and answer the set given one cycle earlier. They
  // hold the lines still to be read and the line that s1 decides to read in that cycle.
  logic [NumWays-1:0] busy_ways_d;
  logic [NumWays-1:0] busy_ways_q;
  logic               busy_any_q;

  always_comb begin
    busy_ways_d = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (line_rd_q[e] && rd_set_q[e] == victim_set_i) begin
        busy_ways_d[rd_way_q[e]] = 1'b1;
      end
    end
    if (s1_valid_q && s1_line_data && s1_set == victim_set_i) begin
      busy_ways_d[s1_way] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_ways_q <= '0;
      busy_any_q  <= 1'b0;
    end else begin
      busy_ways_q <= busy_ways_d;
      busy_any_q  <= |line_rd_q || (s1_valid_q && s1_line_data);
    end
  end

  // with no line read pending in any set, the answer holds for every set
  assign victim_busy_ways_o = busy_ways_q;
  assign victim_busy_any_o  = busy_any_q;

  // write-back entry reads, held until the entry has all its rows
  entry_mask_t wb_pick;
  entry_idx_t  wb_entry;
  logic        wb_take;

  assign wb_pick        = oldest(wb_rd_q, older_q);
  assign wb_entry       = entry_index(wb_pick);
  assign snp_wb_rd_id_o = wb_id_q[wb_entry];
  assign wb_take        = |wb_rd_q && snp_wb_rd_ready_i;

  // s1 holds the entry too, so a WB_ACK in that cycle cannot free it
  always_comb begin
    snp_wb_hold_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (wb_rd_q[e]) begin
        snp_wb_hold_o[wb_id_q[e]] = 1'b1;
      end
    end
    if (s1_valid_q && s1_wb_data) begin
      snp_wb_hold_o[snp_wb_id_i] = 1'b1;
    end
  end

  // snoop data beats to the miss unit, after their response
  entry_mask_t dat_pick;
  entry_idx_t  dat_entry;
  logic        dat_fire;

  assign dat_pick        = oldest(dat_pend_q, older_q);
  assign dat_entry       = entry_index(dat_pick);
  assign snp_dat_valid_o = |dat_pend_q && data_full_q[dat_entry] && rsp_done_q[dat_entry];
  assign dat_fire        = snp_dat_valid_o && snp_dat_ready_i;

  always_comb begin
    snp_dat_o      = '0;
    snp_dat_o.op   = DatSnoop;
    snp_dat_o.id   = snoop_id_q[dat_entry];
    snp_dat_o.data = data_buf_q[dat_entry];
  end

  // entry bookkeeping
  entry_mask_t             rsp_on_wire;
  entry_mask_t             release_mask;
  logic        [OwedW-1:0] owed_q;
  logic        [OwedW-1:0] release_count;

  always_comb begin
    release_count = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      rsp_on_wire[e] = rsp_valid_o && rsp_snoop_q && rsp_entry_q == entry_idx_t'(e);
      release_mask[e] = busy_q[e] && (rsp_done_q[e] || rsp_on_wire[e]) &&
                        !(dat_pend_q[e] && !(dat_fire && dat_entry == entry_idx_t'(e)));
      release_count += OwedW'(release_mask[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      older_q     <= '0;
      snoop_id_q  <= '0;
      rsp_pend_q  <= '0;
      rsp_done_q  <= '0;
      rsp_state_q <= '{default: MesiI};
      rsp_data_q  <= '0;
      line_rd_q   <= '0;
      rd_set_q    <= '0;
      rd_way_q    <= '0;
      wb_rd_q     <= '0;
      wb_id_q     <= '0;
      dat_pend_q  <= '0;
      data_full_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        // acceptance
        if (alloc_mask[e]) begin
          busy_q[e]      <= 1'b1;
          snoop_id_q[e]  <= snp_i.id;
          rsp_pend_q[e]  <= 1'b0;
          rsp_done_q[e]  <= 1'b0;
          line_rd_q[e]   <= 1'b0;
          wb_rd_q[e]     <= 1'b0;
          dat_pend_q[e]  <= 1'b0;
          data_full_q[e] <= 1'b0;
          for (int unsigned j = 0; j < Entries; j++) begin
            older_q[j][e] <= busy_q[j] && !release_mask[j];
            older_q[e][j] <= 1'b0;
          end
        end

        // decision at the end of s1
        if (s1_valid_q && s1_entry_q == entry_idx_t'(e)) begin
          rsp_pend_q[e]  <= 1'b1;
          rsp_state_q[e] <= s1_new_state;
          rsp_data_q[e]  <= s1_line_data || s1_wb_data;
          dat_pend_q[e]  <= s1_line_data || s1_wb_data;
          line_rd_q[e]   <= s1_line_data;
          rd_set_q[e]    <= s1_set;
          rd_way_q[e]    <= s1_way;
          wb_rd_q[e]     <= s1_wb_data;
          wb_id_q[e]     <= snp_wb_id_i;
        end

        // response
        if (send_snoop && rsp_pick[e]) begin
          rsp_pend_q[e] <= 1'b0;
        end
        if (rsp_on_wire[e]) begin
          rsp_done_q[e] <= 1'b1;
        end

        // data
        if (snp_data_req_o && line_last && line_pick[e]) begin
          line_rd_q[e] <= 1'b0;
        end
        if (ret_valid_q && ret_row_q == RowSelWidth'(RowsPerLine - 1) &&
            ret_entry_q == entry_idx_t'(e)) begin
          data_full_q[e] <= 1'b1;
        end
        if (wb_take && wb_pick[e]) begin
          wb_rd_q[e]     <= 1'b0;
          data_full_q[e] <= 1'b1;
        end
        if (dat_fire && dat_pick[e]) begin
          dat_pend_q[e] <= 1'b0;
        end

        if (release_mask[e]) begin
          busy_q[e] <= 1'b0;
        end
      end
    end
  end

  // Data buffer, written by row from the array or whole from a write-back
  // entry. The entry being read from a write-back entry takes the line in
  // every cycle until the read is ready, so the late ready does not reach the
  // write enables of a whole line. The entry counts as full only from then.
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (ret_valid_q && ret_entry_q == entry_idx_t'(e)) begin
        data_buf_q[e][ret_row_q] <= snp_data_rdata_i;
      end
      if (wb_pick[e]) begin
        data_buf_q[e] <= snp_wb_rd_data_i;
      end
    end
  end

  // Snoop credits: the full depth after link up, then one per released entry.
  // The credit leaves from a flop, so no input port reaches snp_credit_o.
  logic credit_d;
  logic credit_q;

  assign credit_d = link_up_i && !tag_starved_i && owed_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= OwedW'(Entries);
      credit_q <= 1'b0;
    end else begin
      owed_q   <= owed_q + release_count - OwedW'(credit_d);
      credit_q <= credit_d;
    end
  end

  assign snp_credit_o = credit_q;

  // an mshr match changes no outcome
  logic unused_inputs;
  assign unused_inputs = snp_mshr_hit_i;

  // assertions
  logic        [Entries-1:0][AgeW-1:0] rsp_age_q;
  entry_mask_t                         rsp_starved_q;
  logic        [    OwedW:0]           busy_count;

  always_comb begin
    busy_count = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      busy_count += (OwedW + 1)'(busy_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_age_q     <= '0;
      rsp_starved_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (alloc_mask[e]) begin
          rsp_age_q[e]     <= AgeW'(1);
          rsp_starved_q[e] <= 1'b0;
        end else if (busy_q[e] && !rsp_done_q[e]) begin
          if (rsp_age_q[e] != AgeW'(RspBound)) begin
            rsp_age_q[e] <= rsp_age_q[e] + 1'b1;
          end
          if (!rsp_credit_ok) begin
            rsp_starved_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_entry_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q[e] && !rsp_done_q[e] && !rsp_on_wire[e] && rsp_age_q[e] == AgeW'(RspBound)
      |-> rsp_starved_q[e] || !rsp_credit_ok)
    else $error("snoop response later than %0d cycles with credits available", RspBound);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rsp_pend_q[e] || line_rd_q[e] || wb_rd_q[e] || dat_pend_q[e]) |-> busy_q[e])
    else $error("work pending on a free snoop entry");

    assert property (@(posedge clk_i) disable iff (!rst_ni) line_rd_q[e] |-> !wb_rd_q[e])
    else $error("snoop data from both the line and a write-back entry");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_resv_ways_o == (snp_data_req_o ? NumWays'(1) << snp_data_way_o : '0))
  else $error("snoop reservation differs from the snoop data read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_data_req_o |-> line_rd_q[rd_entry_q] && rd_set_q[rd_entry_q] == rd_set_out_q &&
                       rd_way_q[rd_entry_q] == rd_way_out_q)
  else $error("snoop data read of an entry with no line to read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_valid_i |-> !(&busy_q))
  else $error("snoop received without a free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    OwedW'(busy_count) + owed_q + OwedW'(credit_q) <= OwedW'(Entries))
  else $error("snoop credit count exceeds the queue depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rsp_credit_q == '1 && rsp_credit_i && !(send_snoop || send_ack)))
  else $error("response credit counter overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> $onehot0(
      snp_tag_hit_way_i
  ))
  else $error("snoop tag hit in more than one way");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_dat_valid_o && !snp_dat_ready_i |=> snp_dat_valid_o && $stable(
      snp_dat_o
  ))
  else $error("snoop data beat changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_ack_valid_i && !comp_ack_ready_o |=> comp_ack_valid_i && $stable(
      comp_ack_id_i
  ))
  else $error("completion ack withdrawn before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && s1_valid_q |-> !(s2_set_q == s1_set && s2_update_q && s1_hit && s1_way == s2_way_q))
  else $error("two snoops to one line in the pipe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_update_valid_o |-> snp_update_state_o != MesiM && snp_update_state_o != MesiE)
  else $error("snoop update raises a line state");

  // SNP_INVAL is answered I and a hit line goes to I at the next edge
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval |-> s1_new_state == MesiI)
  else $error("SNP_INVAL answered with the line still held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && s1_hit && s1_mesi != MesiI |=>
    snp_update_valid_o && snp_update_state_o == MesiI &&
    snp_update_set_o == $past(
      s1_set
  ) && snp_update_way_o == $past(
      s1_way
  ))
  else $error("SNP_INVAL hit left the line valid");

  // one SNP_RSP per accepted snoop
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_snoop_q |-> busy_q[rsp_entry_q] && !rsp_done_q[rsp_entry_q])
  else $error("second SNP_RSP for one snoop");

  // a conflict reaches s2 with its line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_conflict |=> conflict_valid_o && conflict_line_o == $past(
      s1_line_q
  ))
  else $error("s1 conflict not passed on in s2");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conflict_valid_o |-> conflict_cause_o inside {CauseConflict, CauseNontxConflict})
  else $error("conflict with a cause other than a conflict");

  // write-set lines are answered invalid, and their data stays in the block
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_w_line && !s1_sets_clear |->
    s1_new_state == MesiI && !s1_line_data && !s1_wb_data)
  else $error("write-set line answered valid or with data");

  // the pipe writes transactionally only into E lines and lines of the write set
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_hit && s1_q_tx_match |->
    !(s1_state.mesi == MesiM && !s1_state.w))
  else $error("transactional drain into an M line outside the write set");

  // snoop outcomes by line state and op
  c_snoop_m_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && !s1_inval && s1_hit && s1_mesi == MesiM);

  c_snoop_m_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && s1_hit && s1_mesi == MesiM);

  c_snoop_e_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && !s1_inval && s1_hit && s1_mesi == MesiE);

  c_snoop_e_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && s1_hit && s1_mesi == MesiE);

  c_snoop_s_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && !s1_inval && s1_hit && s1_mesi == MesiS);

  c_snoop_s_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && s1_hit && s1_mesi == MesiS);

  c_snoop_absent_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && !s1_inval && !s1_hit && !snp_wb_hit_i);

  c_snoop_absent_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && !s1_hit && !snp_wb_hit_i);

  c_snoop_wb_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && !s1_inval && !s1_hit && snp_wb_hit_i);

  c_snoop_wb_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && !s1_hit && snp_wb_hit_i);

  // drain of the snooped line
  c_snoop_s1_drain_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && dr_d1_valid_i && dr_d1_line_i == s1_line_q);

  c_snoop_s1_drain_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q && s1_q_match);

  // transactional outcomes
  c_snoop_inval_r :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && s1_hit && s1_state.r && !s1_state.w && s1_conflict);

  c_snoop_shared_r :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && !s1_inval && s1_hit && s1_state.r && !s1_w && !s1_sets_clear);

  c_snoop_w_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && !s1_inval && s1_w_line && s1_conflict);

  c_snoop_w_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && s1_w_line && s1_conflict);

  c_snoop_load_match :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_inval && s1_load_match && s1_conflict);

  c_snoop_drain_d1_tx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_hit && s1_d1_match && dr_d1_tx_i && s1_conflict);

  c_snoop_drain_queued_tx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_hit && s1_q_tx_match && s1_conflict);

  c_snoop_drain_queued_plain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_hit && s1_q_match && !s1_q_tx_match && s1_state.mesi == MesiE);

  c_snoop_drain_queued_fill_way :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_hit && s1_q_line && s1_fill_way && s1_state.mesi == MesiE);

  c_snoop_commit_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_conflict_raw && s1_sets_clear);

  c_snoop_conflict_req_tx :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s1_conflict && s1_req_tx_q);

  c_snoop_conflict_req_plain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s1_conflict && !s1_req_tx_q);

  if (Cfg.SigEnable) begin : gen_sig_covers
    c_snoop_sig_shared :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && !s1_inval && !s1_hit && s1_sig);

    c_snoop_sig_inval :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_inval && !s1_hit && s1_sig && s1_conflict);
  end

  // credits
  c_snoop_credit_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    link_up_i && tag_starved_i && owed_q != '0);

  c_rsp_credit_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    !rsp_credit_ok && (|rsp_pend_q || comp_ack_valid_i));

endmodule
