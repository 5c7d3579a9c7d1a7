module fv_miss
  import adl_pkg::*;
#(
    parameter int unsigned HomeDepth = 4,
    parameter bit Progress = 1'b0,
    parameter int unsigned FillBound = 24,
    localparam adl_cfg_t Cfg = '{
        PaWidth: 44,
        Sets: 64,
        Ways: 8,
        LineBytes: 64,
        MshrEntries: 4,
        LoadWaitEntries: 4,
        OverlayEntries: 2,
        StoreBufferEntries: 8,
        WriteBackEntries: 2,
        FillBufferEntries: 2,
        SnoopQueueEntries: 4,
        MaxNesting: 7,
        SigEnable: 1'b0,
        SigBits: 2048,
        SigHashes: 4,
        LoadIdWidth: 6
    },
    localparam int unsigned MshrNum = Cfg.MshrEntries,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbNum = Cfg.WriteBackEntries,
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    input logic          req_credit_i,
    input logic          fill_valid_i,
    input adl_fab_fill_t fill_i,
    input logic          ack_valid_i,
    input adl_fab_ack_t  ack_i,
    input logic          dat_wb_credit_i,
    input logic          dat_snp_credit_i,

    input adl_line_state_t [NumSets-1:0][NumWays-1:0] line_state_i,
    input logic            [NumSets-1:0][LruBits-1:0] lru_state_i,

    input logic                          ld_miss_valid_i,
    input adl_load_miss_t                ld_miss_i,
    input logic                          dr_miss_valid_i,
    input adl_drain_miss_t               dr_miss_i,
    input logic                          fill_rsp_ready_i,
    input logic            [MshrNum-1:0] sb_mshr_wait_i,

    input logic                     dr_d1_valid_i,
    input logic [LineAddrWidth-1:0] dr_d1_line_i,
    input logic                     dr_d1_tx_i,
    input logic                     dr_clean_valid_i,
    input logic [     WayWidth-1:0] dr_clean_way_i,

    input logic                             fill_tag_rd_gnt_i,
    input logic [NumWays-1:0][TagWidth-1:0] fill_tag_rd_tags_i,
    input logic                             fill_tag_wr_gnt_i,
    input logic [RowBits-1:0]               fill_data_rdata_i,
    input logic                             snp_data_req_i,
    input logic [WayWidth-1:0]              snp_data_way_i,

    input logic                             snp_miss_valid_i,
    input logic         [LineAddrWidth-1:0] snp_miss_line_i,
    input logic         [        WbIdW-1:0] snp_wb_rd_id_i,
    input logic         [        WbNum-1:0] snp_wb_hold_i,
    input logic                             snp_dat_valid_i,
    input adl_fab_dat_t                     snp_dat_i,
    input logic                             comp_ack_ready_i,
    input logic         [      NumWays-1:0] victim_busy_ways_i,
    input logic                             victim_busy_any_i,

    input logic tx_active_i,
    input logic tx_abort_i,
    input logic victim_hold_i
);

  localparam int unsigned CountW = 4;
  localparam int unsigned MshrBusyW = $clog2(Cfg.MshrEntries + 1);

  // unit under proof
  logic                                   req_valid;
  adl_fab_req_t                           req;
  logic                                   fill_credit;
  logic                                   ack_credit;
  logic                                   dat_valid;
  adl_fab_dat_t                           dat;
  logic                                   ld_miss_room1;
  logic                                   ld_miss_room2;
  logic                                   dr_miss_ready;
  logic          [           MshrIdW-1:0] dr_miss_id;
  logic                                   fill_rsp_valid;
  adl_load_rsp_t                          fill_rsp;
  logic                                   mshr_done_valid;
  logic          [           MshrIdW-1:0] mshr_done_id;
  logic                                   mshr_done_error;
  logic                                   fill_tag_rd_req;
  logic          [          SetWidth-1:0] fill_tag_rd_set;
  logic                                   fill_tag_wr_req;
  logic          [          SetWidth-1:0] fill_tag_wr_set;
  logic          [          WayWidth-1:0] fill_tag_wr_way;
  logic          [          TagWidth-1:0] fill_tag_wr_tag;
  adl_mesi_e                              fill_tag_wr_state;
  logic                                   fill_tag_wr_r;
  logic                                   victim_inval_valid;
  logic          [          SetWidth-1:0] victim_inval_set;
  logic          [          WayWidth-1:0] victim_inval_way;
  logic                                   clean_ack_valid;
  logic          [          SetWidth-1:0] clean_ack_set;
  logic          [          WayWidth-1:0] clean_ack_way;
  logic                                   fill_data_req;
  logic                                   fill_data_we;
  logic          [          WayWidth-1:0] fill_data_way;
  logic          [DataMacroAddrWidth-1:0] fill_data_row;
  logic          [           RowBits-1:0] fill_data_wdata;
  logic          [           NumWays-1:0] fill_resv_ways;
  logic                                   snp_wb_hit;
  logic          [             WbIdW-1:0] snp_wb_id;
  logic                                   snp_mshr_hit;
  logic          [          LineBits-1:0] snp_wb_rd_data;
  logic                                   snp_wb_rd_ready;
  logic                                   snp_dat_ready;
  logic                                   comp_ack_valid;
  logic          [           MshrIdW-1:0] comp_ack_id;
  logic          [          SetWidth-1:0] victim_set;
  logic                                   tx_busy;
  logic                                   capacity_abort;
  logic                                   sig_insert_valid;
  logic          [     LineAddrWidth-1:0] sig_insert_line;
  logic                                   fill_error_event;
  logic          [         MshrBusyW-1:0] mshr_busy;
  logic                                   dr_clean_busy;
  logic                                   dr_clean_ready;

  // set-indexed reads of adl_tag
  logic            [Cfg.FillBufferEntries-1:0][SetWidth-1:0] fill_state_set;
  adl_line_state_t [Cfg.FillBufferEntries-1:0][ NumWays-1:0] fill_state;
  logic            [Cfg.FillBufferEntries-1:0][ LruBits-1:0] fill_lru;

  always_comb begin
    for (int f = 0; f < Cfg.FillBufferEntries; f++) begin
      fill_state[f] = line_state_i[fill_state_set[f]];
      fill_lru[f]   = lru_state_i[fill_state_set[f]];
    end
  end

  adl_miss #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .link_up_i           (link_up_i),
      .req_valid_o         (req_valid),
      .req_o               (req),
      .req_credit_i        (req_credit_i),
      .fill_valid_i        (fill_valid_i),
      .fill_i              (fill_i),
      .fill_credit_o       (fill_credit),
      .ack_valid_i         (ack_valid_i),
      .ack_i               (ack_i),
      .ack_credit_o        (ack_credit),
      .dat_valid_o         (dat_valid),
      .dat_o               (dat),
      .dat_wb_credit_i     (dat_wb_credit_i),
      .dat_snp_credit_i    (dat_snp_credit_i),
      .fill_state_set_o    (fill_state_set),
      .fill_state_i        (fill_state),
      .fill_lru_i          (fill_lru),
      .ld_miss_valid_i     (ld_miss_valid_i),
      .ld_miss_i           (ld_miss_i),
      .ld_miss_room1_o     (ld_miss_room1),
      .ld_miss_room2_o     (ld_miss_room2),
      .dr_miss_valid_i     (dr_miss_valid_i),
      .dr_miss_i           (dr_miss_i),
      .dr_miss_ready_o     (dr_miss_ready),
      .dr_miss_id_o        (dr_miss_id),
      .fill_rsp_valid_o    (fill_rsp_valid),
      .fill_rsp_o          (fill_rsp),
      .fill_rsp_ready_i    (fill_rsp_ready_i),
      .mshr_done_valid_o   (mshr_done_valid),
      .mshr_done_id_o      (mshr_done_id),
      .mshr_done_error_o   (mshr_done_error),
      .sb_mshr_wait_i      (sb_mshr_wait_i),
      .dr_d1_valid_i       (dr_d1_valid_i),
      .dr_d1_line_i        (dr_d1_line_i),
      .dr_d1_tx_i          (dr_d1_tx_i),
      .dr_clean_busy_o     (dr_clean_busy),
      .dr_clean_valid_i    (dr_clean_valid_i),
      .dr_clean_line_i     (dr_d1_line_i),
      .dr_clean_way_i      (dr_clean_way_i),
      .dr_clean_ready_o    (dr_clean_ready),
      .fill_tag_rd_req_o   (fill_tag_rd_req),
      .fill_tag_rd_set_o   (fill_tag_rd_set),
      .fill_tag_rd_gnt_i   (fill_tag_rd_gnt_i),
      .fill_tag_rd_tags_i  (fill_tag_rd_tags_i),
      .fill_tag_wr_req_o   (fill_tag_wr_req),
      .fill_tag_wr_set_o   (fill_tag_wr_set),
      .fill_tag_wr_way_o   (fill_tag_wr_way),
      .fill_tag_wr_tag_o   (fill_tag_wr_tag),
      .fill_tag_wr_state_o (fill_tag_wr_state),
      .fill_tag_wr_r_o     (fill_tag_wr_r),
      .fill_tag_wr_gnt_i   (fill_tag_wr_gnt_i),
      .victim_inval_valid_o(victim_inval_valid),
      .victim_inval_set_o  (victim_inval_set),
      .victim_inval_way_o  (victim_inval_way),
      .clean_ack_valid_o   (clean_ack_valid),
      .clean_ack_set_o     (clean_ack_set),
      .clean_ack_way_o     (clean_ack_way),
      .fill_data_req_o     (fill_data_req),
      .fill_data_we_o      (fill_data_we),
      .fill_data_way_o     (fill_data_way),
      .fill_data_row_o     (fill_data_row),
      .fill_data_wdata_o   (fill_data_wdata),
      .fill_data_rdata_i   (fill_data_rdata_i),
      .fill_resv_ways_o    (fill_resv_ways),
      .snp_data_req_i      (snp_data_req_i),
      .snp_data_way_i      (snp_data_way_i),
      .snp_miss_valid_i    (snp_miss_valid_i),
      .snp_miss_line_i     (snp_miss_line_i),
      .snp_wb_hit_o        (snp_wb_hit),
      .snp_wb_id_o         (snp_wb_id),
      .snp_mshr_hit_o      (snp_mshr_hit),
      .snp_wb_rd_id_i      (snp_wb_rd_id_i),
      .snp_wb_rd_data_o    (snp_wb_rd_data),
      .snp_wb_rd_ready_o   (snp_wb_rd_ready),
      .snp_wb_hold_i       (snp_wb_hold_i),
      .snp_dat_valid_i     (snp_dat_valid_i),
      .snp_dat_i           (snp_dat_i),
      .snp_dat_ready_o     (snp_dat_ready),
      .comp_ack_valid_o    (comp_ack_valid),
      .comp_ack_id_o       (comp_ack_id),
      .comp_ack_ready_i    (comp_ack_ready_i),
      .victim_set_o        (victim_set),
      .victim_busy_ways_i  (victim_busy_ways_i),
      .victim_busy_any_i   (victim_busy_any_i),
      .tx_active_i         (tx_active_i),
      .tx_abort_i          (tx_abort_i),
      .victim_hold_i       (victim_hold_i),
      .tx_busy_o           (tx_busy),
      .capacity_abort_o    (capacity_abort),
      .sig_insert_valid_o  (sig_insert_valid),
      .sig_insert_line_o   (sig_insert_line),
      .fill_error_event_o  (fill_error_event),
      .mshr_busy_o         (mshr_busy)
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

  // home-node credit pools: what the home node has sent minus what it got
  // back (REQ and both DAT out pools), or what the block has sent minus what
  // the home node used (fill and WB_ACK)
  logic [CountW-1:0] req_out_q;
  logic [CountW-1:0] wb_dat_out_q;
  logic [CountW-1:0] snp_dat_out_q;
  logic [CountW-1:0] fill_held_q;
  logic [CountW-1:0] ack_held_q;
  logic              wb_beat;
  logic              snp_beat;

  assign wb_beat  = dat_valid && dat.op == DatWriteBack;
  assign snp_beat = dat_valid && dat.op == DatSnoop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_q     <= '0;
      wb_dat_out_q  <= '0;
      snp_dat_out_q <= '0;
      fill_held_q   <= '0;
      ack_held_q    <= '0;
    end else begin
      req_out_q     <= req_out_q + CountW'(req_credit_i) - CountW'(req_valid);
      wb_dat_out_q  <= wb_dat_out_q + CountW'(dat_wb_credit_i) - CountW'(wb_beat);
      snp_dat_out_q <= snp_dat_out_q + CountW'(dat_snp_credit_i) - CountW'(snp_beat);
      fill_held_q   <= fill_held_q + CountW'(fill_credit) - CountW'(fill_valid_i);
      ack_held_q    <= ack_held_q + CountW'(ack_credit) - CountW'(ack_valid_i);
    end
  end

  fv_assume u_req_credit (.cond_i(!req_credit_i || (link_up_i && req_out_q < CountW'(HomeDepth))));
  fv_assume u_wb_dat_credit (
      .cond_i(!dat_wb_credit_i || (link_up_i && wb_dat_out_q < CountW'(HomeDepth)))
  );
  fv_assume u_snp_dat_credit (
      .cond_i(!dat_snp_credit_i || (link_up_i && snp_dat_out_q < CountW'(HomeDepth)))
  );

  // Home node per request. A fill answers a read request that has none yet,
  // at most one per request, and a WB_ACK answers a write-back whose data
  // beat has arrived.
  logic [MshrNum-1:0] read_out_q;
  logic [MshrNum-1:0] read_unique_q;
  logic [  WbNum-1:0] wb_out_q;
  logic [  WbNum-1:0] wb_data_q;
  logic               read_req;
  logic               wb_req;
  logic [MshrIdW-1:0] fill_id;
  logic [  WbIdW-1:0] ack_id;

  assign read_req = req_valid && (req.op == ReqRdShared || req.op == ReqRdUnique);
  assign wb_req   = req_valid && (req.op == ReqWrBack || req.op == ReqWrClean);
  assign fill_id  = fill_i.id[MshrIdW-1:0];
  assign ack_id   = ack_i.id[WbIdW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_q    <= '0;
      read_unique_q <= '0;
      wb_out_q      <= '0;
      wb_data_q     <= '0;
    end else begin
      for (int m = 0; m < MshrNum; m++) begin
        if (read_req && req.id == TxnIdWidth'(m)) begin
          read_out_q[m]    <= 1'b1;
          read_unique_q[m] <= req.op == ReqRdUnique;
        end else if (fill_valid_i && fill_id == MshrIdW'(m)) begin
          read_out_q[m] <= 1'b0;
        end
      end
      for (int k = 0; k < WbNum; k++) begin
        if (wb_req && req.id == TxnIdWidth'(k)) begin
          wb_out_q[k] <= 1'b1;
        end else if (ack_valid_i && ack_id == WbIdW'(k)) begin
          wb_out_q[k] <= 1'b0;
        end
        if (wb_beat && dat.id == TxnIdWidth'(k)) begin
          wb_data_q[k] <= 1'b1;
        end else if (ack_valid_i && ack_id == WbIdW'(k)) begin
          wb_data_q[k] <= 1'b0;
        end
      end
    end
  end

  fv_assume u_fill_credit (.cond_i(!fill_valid_i || fill_held_q != '0));
  fv_assume u_fill_request (
      .cond_i(!fill_valid_i || (fill_i.id < TxnIdWidth'(MshrNum) && read_out_q[fill_id]))
  );
  fv_assume u_fill_grant (
      .cond_i(!fill_valid_i || fill_i.error ||
                                  fill_i.state == MesiE ||
                                  (fill_i.state == MesiS && !read_unique_q[fill_id]))
  );
  fv_assume u_ack_credit (.cond_i(!ack_valid_i || ack_held_q != '0));
  fv_assume u_ack_request (
      .cond_i(!ack_valid_i ||
                                   (ack_i.id < TxnIdWidth'(WbNum) && wb_out_q[ack_id] &&
                                    wb_data_q[ack_id]))
  );

  // pipe and snoop unit contracts
  logic snp_dat_wait_q;
  adl_fab_dat_t snp_dat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_dat_wait_q <= 1'b0;
      snp_dat_q      <= '0;
    end else begin
      snp_dat_wait_q <= snp_dat_valid_i && !snp_dat_ready;
      snp_dat_q      <= snp_dat_i;
    end
  end

  fv_assume u_load_room (.cond_i(!ld_miss_valid_i || (ld_miss_room1 && ld_miss_i.be != '0)));
  fv_assume u_load_tx (.cond_i(!(ld_miss_valid_i && ld_miss_i.tx) || tx_active_i));
  fv_assume u_drain_tx (.cond_i(!(dr_miss_valid_i && dr_miss_i.tx) || tx_active_i));
  fv_assume u_clean_d1 (
      .cond_i(!dr_clean_valid_i ||
              (dr_d1_valid_i && dr_d1_tx_i && tx_active_i && !dr_clean_busy && !dr_miss_valid_i))
  );
  fv_assume u_snoop_beat (
      .cond_i((!snp_dat_valid_i || snp_dat_i.op == DatSnoop) &&
                                  (!snp_dat_wait_q ||
                                   (snp_dat_valid_i && snp_dat_i == snp_dat_q)))
  );

  // Fill bookkeeping per MSHR id, from the fill until the id is requested
  // again: the fill, its COMP_ACK and its mshr_done
  logic [MshrNum-1:0] filled_q;
  logic [MshrNum-1:0] fill_error_q;
  logic [MshrNum-1:0] acked_q;
  logic [MshrNum-1:0] done_q;
  logic               ack_now;
  logic               free_now;
  logic [MshrIdW-1:0] free_id;

  assign ack_now  = comp_ack_valid && comp_ack_ready_i;
  assign free_now = u_dut.u_fill.free_valid_o;
  assign free_id  = u_dut.u_fill.free_id_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q     <= '0;
      fill_error_q <= '0;
      acked_q      <= '0;
      done_q       <= '0;
    end else begin
      for (int m = 0; m < MshrNum; m++) begin
        if (read_req && req.id == TxnIdWidth'(m)) begin
          filled_q[m] <= 1'b0;
          acked_q[m]  <= 1'b0;
          done_q[m]   <= 1'b0;
        end
        if (fill_valid_i && fill_id == MshrIdW'(m)) begin
          filled_q[m]     <= 1'b1;
          fill_error_q[m] <= fill_i.error;
        end
        if (ack_now && comp_ack_id == MshrIdW'(m)) begin
          acked_q[m] <= 1'b1;
        end
        if (mshr_done_valid && mshr_done_id == MshrIdW'(m)) begin
          done_q[m] <= 1'b1;
        end
      end
    end
  end

  // a read request names an MSHR whose last fill has had its COMP_ACK
  fv_assert p_request_id_free (
      .rst_ni(rst_ni),
      .cond_i(!read_req ||
              (req.id < TxnIdWidth'(MshrNum) && !read_out_q[req.id[MshrIdW-1:0]] &&
               (!filled_q[req.id[MshrIdW-1:0]] || acked_q[req.id[MshrIdW-1:0]])))
  );

  // a fill is taken only by an MSHR that holds a sent request
  fv_assert p_fill_to_request (
      .rst_ni(rst_ni),
      .cond_i(!fill_valid_i || (u_dut.u_mshr.valid_q[fill_id] && u_dut.u_mshr.req_sent_q[fill_id]))
  );

  // one COMP_ACK per fill, never before it
  fv_assert p_ack_once (
      .rst_ni(rst_ni),
      .cond_i(!ack_now || (filled_q[comp_ack_id] && !acked_q[comp_ack_id]))
  );

  // one mshr_done per fill, never before it, flagged with the fill's error
  fv_assert p_done_once (
      .rst_ni(rst_ni),
      .cond_i(!mshr_done_valid ||
              (filled_q[mshr_done_id] && !done_q[mshr_done_id] &&
               mshr_done_error == fill_error_q[mshr_done_id]))
  );

  // an MSHR is freed only after its fill, COMP_ACK and mshr_done
  fv_assert p_free_complete (
      .rst_ni(rst_ni),
      .cond_i(!free_now ||
              (filled_q[free_id] && (acked_q[free_id] || (ack_now && comp_ack_id == free_id)) &&
               (done_q[free_id] || (mshr_done_valid && mshr_done_id == free_id))))
  );

  // a fill that is not finished is still held in a fill buffer of its MSHR
  logic [MshrNum-1:0] held;
  logic [MshrNum-1:0] lost;

  always_comb begin
    for (int m = 0; m < MshrNum; m++) begin
      held[m] = 1'b0;
      for (int f = 0; f < Cfg.FillBufferEntries; f++) begin
        held[m] |= u_dut.u_fill.fb_valid_q[f] && u_dut.u_fill.fb_mshr_q[f] == MshrIdW'(m);
      end
      lost[m] = filled_q[m] && !(acked_q[m] && done_q[m]) && !(held[m] && u_dut.u_mshr.valid_q[m]);
    end
  end

  fv_assert p_fill_held (
      .rst_ni(rst_ni),
      .cond_i(lost == '0)
  );

  // Progress run: the neighbours grant every request at once, the home node
  // returns credits while it has room and acknowledges a write-back as soon
  // as its data is in, and only loads miss, outside transactions. Every fill
  // must then get its COMP_ACK and its mshr_done within FillBound cycles.
  logic [MshrNum-1:0][4:0] fill_age_q;
  logic [MshrNum-1:0]      slow;
  logic [NumWays-1:0]      marked;
  logic [  WbNum-1:0]      ack_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_age_q <= '0;
    end else begin
      for (int m = 0; m < MshrNum; m++) begin
        if (fill_valid_i && fill_id == MshrIdW'(m)) begin
          fill_age_q[m] <= 5'd1;
        end else if (filled_q[m] && !(acked_q[m] && done_q[m]) && fill_age_q[m] != '1) begin
          fill_age_q[m] <= fill_age_q[m] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MshrNum; m++) begin
      slow[m] = filled_q[m] && !(acked_q[m] && done_q[m]) && fill_age_q[m] > 5'(FillBound);
    end
    for (int w = 0; w < NumWays; w++) begin
      marked[w] = line_state_i[victim_set][w].r || line_state_i[victim_set][w].w ||
                  line_state_i[u_dut.u_fill.choose_set][w].r ||
                  line_state_i[u_dut.u_fill.choose_set][w].w;
    end
    for (int k = 0; k < WbNum; k++) begin
      ack_owed[k] = wb_out_q[k] && wb_data_q[k];
    end
  end

  if (Progress) begin : gen_progress
    fv_assume u_grants (
        .cond_i(fill_tag_rd_gnt_i && fill_tag_wr_gnt_i && !snp_data_req_i &&
                                comp_ack_ready_i && fill_rsp_ready_i)
    );
    fv_assume u_no_holds (
        .cond_i(!victim_hold_i && victim_busy_ways_i == '0 && !victim_busy_any_i &&
                                  snp_wb_hold_i == '0 && sb_mshr_wait_i == '0 &&
                                  !snp_dat_valid_i && !snp_miss_valid_i)
    );
    fv_assume u_no_transaction (
        .cond_i(!tx_active_i && !tx_abort_i && !dr_clean_valid_i && marked == '0)
    );
    fv_assume u_no_store_miss (.cond_i(!dr_miss_valid_i));

    // A way the fill engine holds takes no drain or load access, so its line state
    // changes only at the snoop, abort and commit edges that this run leaves out.
    logic            [NumWays-1:0]              held_q;
    adl_line_state_t [NumSets-1:0][NumWays-1:0] state_q;
    logic                                       held_changed;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q  <= '0;
        state_q <= '0;
      end else begin
        held_q  <= fill_resv_ways;
        state_q <= line_state_i;
      end
    end

    always_comb begin
      held_changed = 1'b0;
      for (int s = 0; s < NumSets; s++) begin
        for (int w = 0; w < NumWays; w++) begin
          held_changed |= held_q[w] && line_state_i[s][w] != state_q[s][w];
        end
      end
    end

    fv_assume u_held_stable (.cond_i(!held_changed));
    fv_assume u_home_credits (
        .cond_i(link_up_i &&
                                      (req_out_q == CountW'(HomeDepth) || req_credit_i) &&
                                      (wb_dat_out_q == CountW'(HomeDepth) || dat_wb_credit_i))
    );
    fv_assume u_home_acks (.cond_i(ack_owed == '0 || ack_held_q == '0 || ack_valid_i));

    fv_assert p_fill_progress (
        .rst_ni(rst_ni),
        .cond_i(slow == '0)
    );
  end

  // Lemmas for the induction. They tie the per-id bookkeeping above to the
  // MSHR table and the fill buffers, and count the fill credits.
  localparam int unsigned FillNum = Cfg.FillBufferEntries;

  logic [MshrNum-1:0] mshr_valid;
  logic [MshrNum-1:0] mshr_sent;
  logic [MshrNum-1:0] phase_bad;
  logic [FillNum-1:0] buffer_bad;
  logic [        2:0] fb_count;
  logic               fb_shared;
  logic               fb_order_bad;

  assign mshr_valid = u_dut.u_mshr.valid_q;
  assign mshr_sent  = u_dut.u_mshr.req_sent_q;

  always_comb begin
    for (int m = 0; m < MshrNum; m++) begin
      phase_bad[m] = 1'b0;
      if (read_out_q[m]) begin
        phase_bad[m] = !mshr_valid[m] || !mshr_sent[m] || held[m] || filled_q[m] || acked_q[m] ||
                       done_q[m];
      end else if (held[m]) begin
        phase_bad[m] = !mshr_valid[m] || !mshr_sent[m] || !filled_q[m];
      end else if (read_req && req.id == TxnIdWidth'(m)) begin
        // the request sits in the REQ output register
        phase_bad[m] = !mshr_valid[m] || !mshr_sent[m] || held[m] ||
                       (filled_q[m] && !(acked_q[m] && done_q[m]));
      end else begin
        phase_bad[m] = (mshr_valid[m] && mshr_sent[m]) ||
                       (filled_q[m] && !(acked_q[m] && done_q[m]));
      end
    end
    fb_count     = '0;
    fb_shared    = 1'b0;
    fb_order_bad = 1'b0;
    for (int f = 0; f < FillNum; f++) begin
      automatic logic [MshrIdW-1:0] m = u_dut.u_fill.fb_mshr_q[f];
      fb_count += 3'(u_dut.u_fill.fb_valid_q[f]);
      buffer_bad[f] = u_dut.u_fill.fb_valid_q[f] &&
                      (u_dut.u_fill.fb_acked_q[f] != acked_q[m] ||
                       (u_dut.u_fill.fb_installed_q[f] && !u_dut.u_fill.fb_error_q[f]) != done_q[m] ||
                       u_dut.u_fill.fb_error_q[f] != fill_error_q[m] ||
                       (u_dut.u_fill.fb_acked_q[f] && !u_dut.u_fill.fb_installed_q[f]));
      for (int g = 0; g < FillNum; g++) begin
        fb_order_bad |= f == g ? u_dut.u_fill.fb_older_q[f][f] :
                        u_dut.u_fill.fb_valid_q[f] && u_dut.u_fill.fb_valid_q[g] &&
                        u_dut.u_fill.fb_older_q[f][g] == u_dut.u_fill.fb_older_q[g][f];
        fb_shared |= f != g && u_dut.u_fill.fb_valid_q[f] && u_dut.u_fill.fb_valid_q[g] &&
                     u_dut.u_fill.fb_mshr_q[g] == m;
      end
    end
  end

  fv_assert l_phase (
      .rst_ni(rst_ni),
      .cond_i(phase_bad == '0)
  );

  fv_assert l_buffer (
      .rst_ni(rst_ni),
      .cond_i(buffer_bad == '0 && !fb_shared && !fb_order_bad)
  );

  fv_assert l_ack_offer (
      .rst_ni(rst_ni),
      .cond_i(!u_dut.u_fill.ack_lock_q ||
              (u_dut.u_fill.fb_valid_q[u_dut.u_fill.ack_lock_fb_q] &&
               u_dut.u_fill.fb_installed_q[u_dut.u_fill.ack_lock_fb_q] &&
               !u_dut.u_fill.fb_acked_q[u_dut.u_fill.ack_lock_fb_q]))
  );

  // a registered tag write belongs to the oldest buffer not installed, with its rows in,
  // and a registered drop of an S copy to an errored one
  fv_assert l_tag_write (
      .rst_ni(rst_ni),
      .cond_i(!u_dut.u_fill.tw_req_q ||
              (u_dut.u_fill.tag_any && !u_dut.u_fill.tag_error &&
               u_dut.u_fill.fb_tag_read_q[u_dut.u_fill.tag_fb] &&
               u_dut.u_fill.fb_rows_done_q[u_dut.u_fill.tag_fb]))
  );

  fv_assert l_error_drop (
      .rst_ni(rst_ni),
      .cond_i(!u_dut.u_fill.error_inval || (u_dut.u_fill.tag_any && u_dut.u_fill.tag_error))
  );

  fv_assert l_fill_credits (
      .rst_ni(rst_ni),
      .cond_i(fill_held_q == CountW'(u_dut.u_fabric.fill_out_q) &&
              CountW'(u_dut.u_fabric.fill_owed_q) + CountW'(u_dut.u_fabric.fill_out_q) +
              CountW'(u_dut.u_fabric.fill_credit_q) + CountW'(fb_count) == CountW'(FillNum))
  );

  // reachability: a good and an errored fill completing, two fills at once,
  // and an MSHR sending its next request after its fill
  logic [MshrNum-1:0] second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= '0;
    end else begin
      for (int m = 0; m < MshrNum; m++) begin
        if (read_req && req.id == TxnIdWidth'(m) && filled_q[m]) begin
          second_q[m] <= 1'b1;
        end
      end
    end
  end

  fv_cover c_good_fill_freed (
      .rst_ni(rst_ni),
      .cond_i(free_now && !fill_error_q[free_id] && acked_q[free_id] && done_q[free_id])
  );

  fv_cover c_error_fill_freed (
      .rst_ni(rst_ni),
      .cond_i(free_now && mshr_done_valid && mshr_done_error && mshr_done_id == free_id)
  );

  fv_cover c_two_fills (
      .rst_ni(rst_ni),
      .cond_i(fb_count == 3'd2)
  );

  fv_cover c_second_fill (
      .rst_ni(rst_ni),
      .cond_i(fill_valid_i && second_q[fill_id])
  );

  // clean copies: one acknowledged, one dropped by an abort; a capacity request
  fv_cover c_clean_ack (
      .rst_ni(rst_ni),
      .cond_i(clean_ack_valid)
  );

  fv_cover c_copy_dropped (
      .rst_ni(rst_ni),
      .cond_i(u_dut.u_wb.drop_mask != '0)
  );

  fv_cover c_capacity_request (
      .rst_ni(rst_ni),
      .cond_i(capacity_abort)
  );

endmodule
