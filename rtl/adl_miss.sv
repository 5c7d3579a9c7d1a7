module adl_miss
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type load_rsp_t = adl_load_rsp_t,
    parameter type fab_req_t = adl_fab_req_t,
    parameter type fab_fill_t = adl_fab_fill_t,
    parameter type fab_ack_t = adl_fab_ack_t,
    parameter type fab_dat_t = adl_fab_dat_t,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries),
    localparam int unsigned MshrBusyW = $clog2(Cfg.MshrEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // fabric REQ out
    output logic     req_valid_o,
    output fab_req_t req_o,
    input  logic     req_credit_i,

    // fabric DAT in
    input  logic      fill_valid_i,
    input  fab_fill_t fill_i,
    output logic      fill_credit_o,

    // fabric RSP in
    input  logic     ack_valid_i,
    input  fab_ack_t ack_i,
    output logic     ack_credit_o,

    // fabric DAT out
    output logic     dat_valid_o,
    output fab_dat_t dat_o,
    input  logic     dat_wb_credit_i,
    input  logic     dat_snp_credit_i,

    // line state and pseudo-lru of the fill buffers' sets
    output logic            [Cfg.FillBufferEntries-1:0][SetWidth-1:0] fill_state_set_o,
    input  adl_line_state_t [Cfg.FillBufferEntries-1:0][ NumWays-1:0] fill_state_i,
    input  logic            [Cfg.FillBufferEntries-1:0][ LruBits-1:0] fill_lru_i,

    // pipe
    input  logic                                  ld_miss_valid_i,
    input  adl_load_miss_t                        ld_miss_i,
    output logic                                  ld_miss_room1_o,
    output logic                                  ld_miss_room2_o,
    input  logic                                  dr_miss_valid_i,
    input  adl_drain_miss_t                       dr_miss_i,
    output logic                                  dr_miss_ready_o,
    output logic            [        MshrIdW-1:0] dr_miss_id_o,
    output logic                                  fill_rsp_valid_o,
    output load_rsp_t                             fill_rsp_o,
    input  logic                                  fill_rsp_ready_i,
    output logic                                  mshr_done_valid_o,
    output logic            [        MshrIdW-1:0] mshr_done_id_o,
    output logic                                  mshr_done_error_o,
    input  logic            [Cfg.MshrEntries-1:0] sb_mshr_wait_i,

    // clean copies
    input  logic                     dr_d1_valid_i,
    input  logic [LineAddrWidth-1:0] dr_d1_line_i,
    input  logic                     dr_d1_tx_i,
    output logic                     dr_clean_busy_o,
    input  logic                     dr_clean_valid_i,
    input  logic [LineAddrWidth-1:0] dr_clean_line_i,
    input  logic [     WayWidth-1:0] dr_clean_way_i,
    output logic                     dr_clean_ready_o,

    // tag unit
    output logic                                   fill_tag_rd_req_o,
    output logic      [SetWidth-1:0]               fill_tag_rd_set_o,
    input  logic                                   fill_tag_rd_gnt_i,
    input  logic      [ NumWays-1:0][TagWidth-1:0] fill_tag_rd_tags_i,
    output logic                                   fill_tag_wr_req_o,
    output logic      [SetWidth-1:0]               fill_tag_wr_set_o,
    output logic      [WayWidth-1:0]               fill_tag_wr_way_o,
    output logic      [TagWidth-1:0]               fill_tag_wr_tag_o,
    output adl_mesi_e                              fill_tag_wr_state_o,
    output logic                                   fill_tag_wr_r_o,
    input  logic                                   fill_tag_wr_gnt_i,
    output logic                                   victim_inval_valid_o,
    output logic      [SetWidth-1:0]               victim_inval_set_o,
    output logic      [WayWidth-1:0]               victim_inval_way_o,
    output logic                                   clean_ack_valid_o,
    output logic      [SetWidth-1:0]               clean_ack_set_o,
    output logic      [WayWidth-1:0]               clean_ack_way_o,

    // data unit
    output logic                          fill_data_req_o,
    output logic                          fill_data_we_o,
    output logic [          WayWidth-1:0] fill_data_way_o,
    output logic [DataMacroAddrWidth-1:0] fill_data_row_o,
    output logic [           RowBits-1:0] fill_data_wdata_o,
    input  logic [           RowBits-1:0] fill_data_rdata_i,
    output logic [           NumWays-1:0] fill_resv_ways_o,

    // snoop unit
    input  logic                                snp_data_req_i,
    input  logic     [            WayWidth-1:0] snp_data_way_i,
    input  logic                                snp_miss_valid_i,
    input  logic     [       LineAddrWidth-1:0] snp_miss_line_i,
    output logic                                snp_wb_hit_o,
    output logic     [               WbIdW-1:0] snp_wb_id_o,
    output logic                                snp_mshr_hit_o,
    input  logic     [               WbIdW-1:0] snp_wb_rd_id_i,
    output logic     [            LineBits-1:0] snp_wb_rd_data_o,
    output logic                                snp_wb_rd_ready_o,
    input  logic     [Cfg.WriteBackEntries-1:0] snp_wb_hold_i,
    input  logic                                snp_dat_valid_i,
    input  fab_dat_t                            snp_dat_i,
    output logic                                snp_dat_ready_o,
    output logic                                comp_ack_valid_o,
    output logic     [             MshrIdW-1:0] comp_ack_id_o,
    input  logic                                comp_ack_ready_i,
    output logic     [            SetWidth-1:0] victim_set_o,
    input  logic     [             NumWays-1:0] victim_busy_ways_i,
    input  logic                                victim_busy_any_i,

    // transaction control and signature
    input  logic                     tx_active_i,
    input  logic                     tx_abort_i,
    input  logic                     victim_hold_i,
    output logic                     tx_busy_o,
    output logic                     capacity_abort_o,
    output logic                     sig_insert_valid_o,
    output logic [LineAddrWidth-1:0] sig_insert_line_o,

    // register events
    output logic fill_error_event_o,
    output logic [MshrBusyW-1:0] mshr_busy_o
);

  localparam int unsigned MshrNum = Cfg.MshrEntries;
  localparam int unsigned WbNum = Cfg.WriteBackEntries;
  localparam int unsigned FillNum = Cfg.FillBufferEntries;
  localparam int unsigned PendEntries = 4;
  localparam int unsigned PendIdW = $clog2(PendEntries);
  localparam int unsigned OwnerW = (MshrIdW > PendIdW) ? MshrIdW : PendIdW;

  // configuration range: ids travel in the 4-bit fabric id, and the pool and the overlay
  // table report room for two loads
  if (Cfg.MshrEntries < 2 || Cfg.MshrEntries > 2 ** TxnIdWidth) begin : gen_mshr_range
    $error("adl_miss: MshrEntries must be 2 to 16");
  end
  if (Cfg.WriteBackEntries < 2 || Cfg.WriteBackEntries > 2 ** TxnIdWidth) begin : gen_wb_range
    $error("adl_miss: WriteBackEntries must be 2 to 16");
  end
  if (Cfg.FillBufferEntries < 1 || Cfg.FillBufferEntries > Cfg.MshrEntries) begin : gen_fill_range
    $error("adl_miss: FillBufferEntries must be 1 to MshrEntries");
  end
  if (Cfg.LoadWaitEntries < 2 || Cfg.LoadWaitEntries > 2 ** LoadIdWidth) begin : gen_pool_range
    $error("adl_miss: LoadWaitEntries must be 2 to 64");
  end
  if (Cfg.OverlayEntries < 2 || Cfg.OverlayEntries > Cfg.LoadWaitEntries) begin : gen_overlay_range
    $error("adl_miss: OverlayEntries must be 2 to LoadWaitEntries");
  end
  if (Cfg.Sets != NumSets || Cfg.Ways != NumWays || Cfg.LineBytes != LineBytes ||
      Cfg.PaWidth != PaWidth || Cfg.LoadIdWidth != LoadIdWidth) begin : gen_geometry
    $error("adl_miss: the cache geometry and load ids are fixed by adl_pkg");
  end

  // mshr table
  logic                                        ld_owner_pend;
  logic [       OwnerW-1:0]                    ld_owner_idx;
  logic                                        pend_room1;
  logic                                        pend_room2;
  logic                                        relink_valid;
  logic [      PendIdW-1:0]                    relink_pend;
  logic [      MshrIdW-1:0]                    relink_mshr;
  logic                                        dr_block;
  logic [      MshrNum-1:0]                    mshr_valid;
  logic [      MshrNum-1:0][LineAddrWidth-1:0] mshr_line;
  logic [      MshrNum-1:0]                    mshr_req_ready;
  logic [      MshrNum-1:0]                    mshr_req_sent;
  logic [      MshrNum-1:0]                    mshr_unique;
  logic [      MshrNum-1:0]                    mshr_upgrade;
  logic [      MshrNum-1:0]                    mshr_rsv_valid;
  logic [      MshrNum-1:0][     WayWidth-1:0] mshr_rsv_way;
  logic [      MshrNum-1:0]                    mshr_store;
  logic [      MshrNum-1:0]                    mshr_txld_now;
  logic [      MshrNum-1:0]                    mshr_waiting;
  logic [      MshrNum-1:0]                    mshr_txst;
  logic                                        mshr_tx_busy;

  // fill engine
  logic                                        rsv_valid;
  logic [      MshrIdW-1:0]                    rsv_id;
  logic [     WayWidth-1:0]                    rsv_way;
  logic                                        install_valid;
  logic [      MshrIdW-1:0]                    install_id;
  logic                                        free_valid;
  logic [      MshrIdW-1:0]                    free_id;
  logic                                        fb_free;
  logic [      FillNum-1:0]                    fb_valid;
  logic [      FillNum-1:0][      MshrIdW-1:0] fb_mshr;
  logic [      FillNum-1:0]                    fb_error;
  logic [      FillNum-1:0][     LineBits-1:0] fb_data;

  // write-back buffer
  logic                                        wb_free_avail;
  logic [        WbIdW-1:0]                    wb_alloc_idx;
  logic                                        wb_alloc_valid;
  logic [LineAddrWidth-1:0]                    wb_alloc_line;
  logic                                        wb_alloc_clean;
  logic                                        wb_row_valid;
  logic [        WbIdW-1:0]                    wb_row_idx;
  logic [  RowSelWidth-1:0]                    wb_row_sel;
  logic [        WbNum-1:0]                    wb_unacked;
  logic [        WbNum-1:0]                    wb_gone;
  logic [        WbNum-1:0]                    wb_clean;
  logic [        WbNum-1:0][LineAddrWidth-1:0] wb_line;
  logic [        WbNum-1:0]                    wb_req_pending;
  logic [        WbNum-1:0]                    wb_dat_ready;
  logic [        WbNum-1:0][     LineBits-1:0] wb_data;

  // clean copies
  logic                                        victim_wants;
  logic                                        copy_block;
  logic                                        copy_take;
  logic [        WbIdW-1:0]                    copy_idx;
  logic                                        copy_rd_req;
  logic [        WbIdW-1:0]                    copy_rd_idx;
  logic [     SetWidth-1:0]                    copy_rd_set;
  logic [     WayWidth-1:0]                    copy_rd_way;
  logic [        WbNum-1:0]                    copy_pending;
  logic [        WbNum-1:0][     WayWidth-1:0] copy_way;

  // fabric
  logic                                        mshr_req_sent_valid;
  logic [      MshrIdW-1:0]                    mshr_req_id;
  logic                                        wb_req_sent;
  logic [        WbIdW-1:0]                    wb_req_idx;
  logic                                        wb_dat_sent;
  logic [        WbIdW-1:0]                    wb_dat_idx;
  logic                                        ack_valid;
  logic [        WbIdW-1:0]                    ack_id;
  logic                                        pool_room1;
  logic                                        pool_room2;

  assign ack_valid = ack_valid_i;
  assign ack_id    = ack_i.id[WbIdW-1:0];

  // misses also match the entry taken by a victim or a clean copy in this cycle,
  // because a load can miss on that line in the cycle a snoop or the victim engine
  // invalidates it
  logic [WbNum-1:0]                    wb_match_valid;
  logic [WbNum-1:0][LineAddrWidth-1:0] wb_match_line;

  always_comb begin
    wb_match_valid = wb_unacked;
    wb_match_line  = wb_line;
    if (wb_alloc_valid) begin
      wb_match_valid[wb_alloc_idx] = 1'b1;
      wb_match_line[wb_alloc_idx]  = wb_alloc_line;
    end
    if (copy_take) begin
      wb_match_valid[copy_idx] = 1'b1;
      wb_match_line[copy_idx]  = dr_clean_line_i;
    end
  end

  adl_miss_mshr #(
      .Cfg        (Cfg),
      .PendEntries(PendEntries)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ld_miss_valid_i (ld_miss_valid_i),
      .ld_miss_line_i  (ld_miss_i.line),
      .ld_miss_tx_i    (ld_miss_i.tx),
      .ld_owner_pend_o (ld_owner_pend),
      .ld_owner_idx_o  (ld_owner_idx),
      .pend_room1_o    (pend_room1),
      .pend_room2_o    (pend_room2),
      .relink_valid_o  (relink_valid),
      .relink_pend_o   (relink_pend),
      .relink_mshr_o   (relink_mshr),
      .dr_miss_valid_i (dr_miss_valid_i),
      .dr_miss_i       (dr_miss_i),
      .dr_block_i      (dr_block),
      .dr_miss_ready_o (dr_miss_ready_o),
      .dr_miss_id_o    (dr_miss_id_o),
      .wb_unacked_i    (wb_match_valid),
      .wb_line_i       (wb_match_line),
      .wb_gone_i       (wb_gone),
      .req_sent_valid_i(mshr_req_sent_valid),
      .req_sent_id_i   (mshr_req_id),
      .rsv_valid_i     (rsv_valid),
      .rsv_id_i        (rsv_id),
      .rsv_way_i       (rsv_way),
      .install_valid_i (install_valid),
      .install_id_i    (install_id),
      .free_valid_i    (free_valid),
      .free_id_i       (free_id),
      .snp_miss_line_i (snp_miss_line_i),
      .snp_mshr_hit_o  (snp_mshr_hit_o),
      .tx_abort_i      (tx_abort_i),
      .tx_busy_o       (mshr_tx_busy),
      .mshr_txst_o     (mshr_txst),
      .mshr_valid_o    (mshr_valid),
      .mshr_line_o     (mshr_line),
      .mshr_req_ready_o(mshr_req_ready),
      .mshr_req_sent_o (mshr_req_sent),
      .mshr_unique_o   (mshr_unique),
      .mshr_upgrade_o  (mshr_upgrade),
      .mshr_rsv_valid_o(mshr_rsv_valid),
      .mshr_rsv_way_o  (mshr_rsv_way),
      .mshr_store_o    (mshr_store),
      .mshr_txld_now_o (mshr_txld_now)
  );

  adl_miss_wait #(
      .Cfg        (Cfg),
      .load_rsp_t (load_rsp_t),
      .PendEntries(PendEntries)
  ) u_wait (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ld_miss_valid_i       (ld_miss_valid_i),
      .ld_miss_id_i          (ld_miss_i.id),
      .ld_miss_dw_i          (ld_miss_i.dw),
      .ld_miss_overlay_mask_i(ld_miss_i.overlay_mask),
      .ld_miss_overlay_data_i(ld_miss_i.overlay_data),
      .ld_owner_pend_i       (ld_owner_pend),
      .ld_owner_idx_i        (ld_owner_idx),
      .room1_o               (pool_room1),
      .room2_o               (pool_room2),
      .relink_valid_i        (relink_valid),
      .relink_pend_i         (relink_pend),
      .relink_mshr_i         (relink_mshr),
      .fb_valid_i            (fb_valid),
      .fb_mshr_i             (fb_mshr),
      .fb_error_i            (fb_error),
      .fb_data_i             (fb_data),
      .fill_rsp_valid_o      (fill_rsp_valid_o),
      .fill_rsp_o            (fill_rsp_o),
      .fill_rsp_ready_i      (fill_rsp_ready_i),
      .mshr_waiting_o        (mshr_waiting)
  );

  assign ld_miss_room1_o = pool_room1 && pend_room1;
  assign ld_miss_room2_o = pool_room2 && pend_room2;

  adl_miss_fill #(
      .Cfg       (Cfg),
      .fab_fill_t(fab_fill_t)
  ) u_fill (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .fill_valid_i        (fill_valid_i),
      .fill_i              (fill_i),
      .fb_free_o           (fb_free),
      .fill_state_set_o    (fill_state_set_o),
      .fill_state_i        (fill_state_i),
      .fill_lru_i          (fill_lru_i),
      .mshr_valid_i        (mshr_valid),
      .mshr_line_i         (mshr_line),
      .mshr_req_sent_i     (mshr_req_sent),
      .mshr_unique_i       (mshr_unique),
      .mshr_upgrade_i      (mshr_upgrade),
      .mshr_rsv_valid_i    (mshr_rsv_valid),
      .mshr_rsv_way_i      (mshr_rsv_way),
      .mshr_store_i        (mshr_store),
      .mshr_txld_now_i     (mshr_txld_now),
      .mshr_txst_i         (mshr_txst),
      .mshr_waiting_i      (mshr_waiting),
      .rsv_valid_o         (rsv_valid),
      .rsv_id_o            (rsv_id),
      .rsv_way_o           (rsv_way),
      .install_valid_o     (install_valid),
      .install_id_o        (install_id),
      .free_valid_o        (free_valid),
      .free_id_o           (free_id),
      .dr_line_i           (dr_miss_i.line),
      .dr_upgrade_i        (dr_miss_i.upgrade),
      .dr_way_i            (dr_miss_i.way),
      .dr_block_o          (dr_block),
      .fb_valid_o          (fb_valid),
      .fb_mshr_o           (fb_mshr),
      .fb_error_o          (fb_error),
      .fb_data_o           (fb_data),
      .fill_tag_rd_req_o   (fill_tag_rd_req_o),
      .fill_tag_rd_set_o   (fill_tag_rd_set_o),
      .fill_tag_rd_gnt_i   (fill_tag_rd_gnt_i),
      .fill_tag_rd_tags_i  (fill_tag_rd_tags_i),
      .fill_tag_wr_req_o   (fill_tag_wr_req_o),
      .fill_tag_wr_set_o   (fill_tag_wr_set_o),
      .fill_tag_wr_way_o   (fill_tag_wr_way_o),
      .fill_tag_wr_tag_o   (fill_tag_wr_tag_o),
      .fill_tag_wr_state_o (fill_tag_wr_state_o),
      .fill_tag_wr_r_o     (fill_tag_wr_r_o),
      .fill_tag_wr_gnt_i   (fill_tag_wr_gnt_i),
      .victim_inval_valid_o(victim_inval_valid_o),
      .victim_inval_set_o  (victim_inval_set_o),
      .victim_inval_way_o  (victim_inval_way_o),
      .fill_data_req_o     (fill_data_req_o),
      .fill_data_we_o      (fill_data_we_o),
      .fill_data_way_o     (fill_data_way_o),
      .fill_data_row_o     (fill_data_row_o),
      .fill_data_wdata_o   (fill_data_wdata_o),
      .fill_resv_ways_o    (fill_resv_ways_o),
      .snp_data_req_i      (snp_data_req_i),
      .snp_data_way_i      (snp_data_way_i),
      .snp_miss_valid_i    (snp_miss_valid_i),
      .snp_miss_line_i     (snp_miss_line_i),
      .wb_free_avail_i     (wb_free_avail),
      .wb_alloc_idx_i      (wb_alloc_idx),
      .wb_alloc_valid_o    (wb_alloc_valid),
      .wb_alloc_line_o     (wb_alloc_line),
      .wb_alloc_clean_o    (wb_alloc_clean),
      .wb_row_valid_o      (wb_row_valid),
      .wb_row_idx_o        (wb_row_idx),
      .wb_row_sel_o        (wb_row_sel),
      .wb_copy_pending_i   (copy_pending),
      .wb_copy_way_i       (copy_way),
      .wb_line_i           (wb_line),
      .dr_clean_line_i     (dr_clean_line_i),
      .dr_clean_way_i      (dr_clean_way_i),
      .victim_wants_o      (victim_wants),
      .copy_block_o        (copy_block),
      .copy_rd_req_i       (copy_rd_req),
      .copy_rd_idx_i       (copy_rd_idx),
      .copy_rd_set_i       (copy_rd_set),
      .copy_rd_way_i       (copy_rd_way),
      .victim_set_o        (victim_set_o),
      .victim_busy_ways_i  (victim_busy_ways_i),
      .victim_busy_any_i   (victim_busy_any_i),
      .comp_ack_valid_o    (comp_ack_valid_o),
      .comp_ack_id_o       (comp_ack_id_o),
      .comp_ack_ready_i    (comp_ack_ready_i),
      .mshr_done_valid_o   (mshr_done_valid_o),
      .mshr_done_id_o      (mshr_done_id_o),
      .mshr_done_error_o   (mshr_done_error_o),
      .sb_mshr_wait_i      (sb_mshr_wait_i),
      .victim_hold_i       (victim_hold_i),
      .tx_abort_i          (tx_abort_i),
      .capacity_abort_o    (capacity_abort_o),
      .sig_insert_valid_o  (sig_insert_valid_o),
      .sig_insert_line_o   (sig_insert_line_o),
      .fill_error_event_o  (fill_error_event_o)
  );

  adl_miss_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .free_avail_o     (wb_free_avail),
      .alloc_idx_o      (wb_alloc_idx),
      .alloc_valid_i    (wb_alloc_valid),
      .alloc_line_i     (wb_alloc_line),
      .alloc_clean_i    (wb_alloc_clean),
      .row_valid_i      (wb_row_valid),
      .row_idx_i        (wb_row_idx),
      .row_sel_i        (wb_row_sel),
      .row_data_i       (fill_data_rdata_i),
      .victim_wants_i   (victim_wants),
      .copy_block_i     (copy_block),
      .dr_clean_valid_i (dr_clean_valid_i),
      .dr_clean_line_i  (dr_clean_line_i),
      .dr_clean_way_i   (dr_clean_way_i),
      .dr_clean_ready_o (dr_clean_ready_o),
      .copy_take_o      (copy_take),
      .copy_idx_o       (copy_idx),
      .dr_d1_valid_i    (dr_d1_valid_i),
      .dr_d1_line_i     (dr_d1_line_i),
      .dr_clean_busy_o  (dr_clean_busy_o),
      .copy_rd_req_o    (copy_rd_req),
      .copy_rd_idx_o    (copy_rd_idx),
      .copy_rd_set_o    (copy_rd_set),
      .copy_rd_way_o    (copy_rd_way),
      .copy_pending_o   (copy_pending),
      .copy_way_o       (copy_way),
      .clean_ack_valid_o(clean_ack_valid_o),
      .clean_ack_set_o  (clean_ack_set_o),
      .clean_ack_way_o  (clean_ack_way_o),
      .tx_abort_i       (tx_abort_i),
      .req_sent_valid_i (wb_req_sent),
      .req_sent_idx_i   (wb_req_idx),
      .dat_sent_valid_i (wb_dat_sent),
      .dat_sent_idx_i   (wb_dat_idx),
      .ack_valid_i      (ack_valid),
      .ack_id_i         (ack_id),
      .unacked_o        (wb_unacked),
      .gone_o           (wb_gone),
      .line_o           (wb_line),
      .clean_o          (wb_clean),
      .req_pending_o    (wb_req_pending),
      .dat_ready_o      (wb_dat_ready),
      .data_o           (wb_data),
      .snp_miss_line_i  (snp_miss_line_i),
      .snp_wb_hit_o     (snp_wb_hit_o),
      .snp_wb_id_o      (snp_wb_id_o),
      .snp_wb_rd_id_i   (snp_wb_rd_id_i),
      .snp_wb_rd_data_o (snp_wb_rd_data_o),
      .snp_wb_rd_ready_o(snp_wb_rd_ready_o),
      .snp_wb_hold_i    (snp_wb_hold_i)
  );

  adl_miss_fabric #(
      .Cfg      (Cfg),
      .fab_req_t(fab_req_t),
      .fab_dat_t(fab_dat_t)
  ) u_fabric (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_up_i       (link_up_i),
      .req_valid_o     (req_valid_o),
      .req_o           (req_o),
      .req_credit_i    (req_credit_i),
      .mshr_req_ready_i(mshr_req_ready),
      .mshr_line_i     (mshr_line),
      .mshr_unique_i   (mshr_unique),
      .mshr_req_sent_o (mshr_req_sent_valid),
      .mshr_req_id_o   (mshr_req_id),
      .wb_req_pending_i(wb_req_pending),
      .wb_line_i       (wb_line),
      .wb_clean_i      (wb_clean),
      .wb_req_sent_o   (wb_req_sent),
      .wb_req_idx_o    (wb_req_idx),
      .dat_valid_o     (dat_valid_o),
      .dat_o           (dat_o),
      .dat_wb_credit_i (dat_wb_credit_i),
      .dat_snp_credit_i(dat_snp_credit_i),
      .snp_dat_valid_i (snp_dat_valid_i),
      .snp_dat_i       (snp_dat_i),
      .snp_dat_ready_o (snp_dat_ready_o),
      .wb_dat_ready_i  (wb_dat_ready),
      .wb_data_i       (wb_data),
      .wb_dat_sent_o   (wb_dat_sent),
      .wb_dat_idx_o    (wb_dat_idx),
      .fill_valid_i    (fill_valid_i),
      .fb_free_i       (fb_free),
      .fb_valid_i      (fb_valid),
      .fill_credit_o   (fill_credit_o),
      .ack_valid_i     (ack_valid),
      .ack_credit_o    (ack_credit_o)
  );

  // occupancy
  always_comb begin
    mshr_busy_o = '0;
    for (int m = 0; m < MshrNum; m++) begin
      mshr_busy_o = mshr_busy_o + MshrBusyW'(mshr_valid[m]);
    end
  end

  // the cycle of a capacity abort request still counts as busy, so a commit cannot
  // start ahead of the abort it would otherwise hide
  assign tx_busy_o = mshr_tx_busy || capacity_abort_o;

  // assertions
  a_ack_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ack_valid_i || (int'(ack_i.id) < int'(WbNum)));

  a_clean_from_d1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dr_clean_valid_i || (dr_d1_valid_i && dr_d1_tx_i && (dr_clean_line_i == dr_d1_line_i)));

  a_clean_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dr_clean_valid_i && dr_clean_busy_o));

  a_load_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ld_miss_valid_i || (ld_miss_i.be != '0));

  a_room_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ld_miss_room2_o || ld_miss_room1_o);

  a_tx_load_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ld_miss_valid_i && ld_miss_i.tx) || tx_active_i);

  a_tx_drain_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dr_miss_valid_i && dr_miss_i.tx) || tx_active_i);

  a_capacity_in_tx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capacity_abort_o |-> $past(
      tx_active_i && !tx_abort_i
  ));

  // per mshr id, from its request: fill seen, COMP_ACK sent, mshr_done raised
  logic [MshrNum-1:0] fill_seen_q;
  logic [MshrNum-1:0] fill_error_q;
  logic [MshrNum-1:0] fill_acked_q;
  logic [MshrNum-1:0] fill_done_q;
  logic [MshrNum-1:0] fill_held;
  logic [MshrIdW-1:0] fill_id;
  logic               comp_ack_now;

  assign fill_id      = fill_i.id[MshrIdW-1:0];
  assign comp_ack_now = comp_ack_valid_o && comp_ack_ready_i;

  always_comb begin
    fill_held = '0;
    for (int f = 0; f < FillNum; f++) begin
      if (fb_valid[f]) begin
        fill_held[fb_mshr[f]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_seen_q  <= '0;
      fill_error_q <= '0;
      fill_acked_q <= '0;
      fill_done_q  <= '0;
    end else begin
      for (int m = 0; m < MshrNum; m++) begin
        if (mshr_req_sent_valid && mshr_req_id == MshrIdW'(m)) begin
          fill_seen_q[m]  <= 1'b0;
          fill_acked_q[m] <= 1'b0;
          fill_done_q[m]  <= 1'b0;
        end
        if (fill_valid_i && fill_id == MshrIdW'(m)) begin
          fill_seen_q[m]  <= 1'b1;
          fill_error_q[m] <= fill_i.error;
        end
        if (comp_ack_now && comp_ack_id_o == MshrIdW'(m)) begin
          fill_acked_q[m] <= 1'b1;
        end
        if (mshr_done_valid_o && mshr_done_id_o == MshrIdW'(m)) begin
          fill_done_q[m] <= 1'b1;
        end
      end
    end
  end

  a_req_after_comp_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mshr_req_sent_valid || !fill_seen_q[mshr_req_id] || fill_acked_q[mshr_req_id]);

  a_comp_ack_per_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !comp_ack_now || (fill_seen_q[comp_ack_id_o] && !fill_acked_q[comp_ack_id_o]));

  a_done_per_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mshr_done_valid_o ||
    (fill_seen_q[mshr_done_id_o] && !fill_done_q[mshr_done_id_o] &&
     (mshr_done_error_o == fill_error_q[mshr_done_id_o])));

  a_free_after_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !free_valid ||
    (fill_seen_q[free_id] &&
     (fill_acked_q[free_id] || (comp_ack_now && comp_ack_id_o == free_id)) &&
     (fill_done_q[free_id] || (mshr_done_valid_o && mshr_done_id_o == free_id))));

  for (genvar m = 0; m < MshrNum; m++) begin : gen_fill_checks
    a_fill_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fill_seen_q[m] && !(fill_acked_q[m] && fill_done_q[m])) ||
      (mshr_valid[m] && fill_held[m]));
  end

endmodule
