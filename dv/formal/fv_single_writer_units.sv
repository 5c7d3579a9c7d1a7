module fv_single_writer_units
  import adl_pkg::*;
#(
    parameter bit SigBuild = 1'b0,
    parameter int unsigned HomeDepth = 2,
    parameter bit Race = 1'b0,
    localparam adl_cfg_t Cfg = '{
        PaWidth: 44,
        Sets: 64,
        Ways: 8,
        LineBytes: 64,
        MshrEntries: 4,
        LoadWaitEntries: 2,
        OverlayEntries: 2,
        StoreBufferEntries: 6,
        WriteBackEntries: 2,
        FillBufferEntries: 1,
        SnoopQueueEntries: 2,
        MaxNesting: 1,
        SigEnable: SigBuild,
        SigBits: 2048,
        SigHashes: 4,
        LoadIdWidth: 6
    },
    localparam int unsigned MshrNum = Cfg.MshrEntries,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbNum = Cfg.WriteBackEntries,
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries),
    localparam int unsigned SnpNum = 2 * Cfg.SnoopQueueEntries,
    localparam int unsigned SnpIdW = $clog2(SnpNum),
    localparam int unsigned FillNum = Cfg.FillBufferEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up,

    input logic          req_credit_i,
    input logic          fill_valid_i,
    input adl_fab_fill_t fill_i,
    input logic          ack_valid_i,
    input adl_fab_ack_t  ack_i,
    input logic          snp_valid_i,
    input adl_fab_snp_t  snp_i,
    input logic          rsp_credit_i,
    input logic          dat_wb_credit_i,
    input logic          dat_snp_credit_i,

    // load pipe
    input logic                     ld_tag_req,
    input logic [     SetWidth-1:0] ld_tag_set,
    input logic [LineAddrWidth-1:0] ld_tag_line,
    input logic                     ld_hit_valid,
    input logic [     SetWidth-1:0] ld_hit_set,
    input logic [     WayWidth-1:0] ld_hit_way,
    input logic                     ld_hit_tx,
    input logic                     ld_miss_valid,
    input adl_load_miss_t           ld_miss,
    input logic                     fill_rsp_ready,
    input logic                     ld_c1_tx_valid,
    input logic [LineAddrWidth-1:0] ld_c1_line,
    input logic                     ld_c2_tx_valid,
    input logic [LineAddrWidth-1:0] ld_c2_line,

    // drain pipe
    input logic                     dr_tag_req,
    input logic [     SetWidth-1:0] dr_tag_set,
    input logic [LineAddrWidth-1:0] dr_tag_line,
    input logic                     dr_d1_valid,
    input logic [LineAddrWidth-1:0] dr_d1_line,
    input logic                     dr_d1_tx,
    input logic                     dr_d1_miss,
    input logic                     dr_d1_clean,
    input logic                     dr_d1_upgrade,
    input logic [     WayWidth-1:0] dr_d1_way,
    input logic                     dr_d1_go,
    input logic [              1:0] dr_write_pick,
    input logic [1:0][         1:0] dr_write_slot,
    input logic [      MshrNum-1:0] sb_mshr_wait,

    // data array, transaction control and signature
    input logic [RowBits-1:0] fill_data_rdata,
    input logic [RowBits-1:0] snp_data_rdata,
    input logic               tx_active,
    input logic               tx_abort,
    input logic               tx_commit,
    input logic               tx_gang_clear,
    input logic               victim_hold,
    input logic               sig_hit
);

  localparam int unsigned CountW = 4;
  localparam int unsigned MshrBusyW = $clog2(Cfg.MshrEntries + 1);

  // units under proof
  logic                                       snp_credit;
  logic                                       rsp_valid;
  adl_fab_rsp_t                               rsp;
  logic                                       req_valid;
  adl_fab_req_t                               req;
  logic                                       fill_credit;
  logic                                       ack_credit;
  logic                                       dat_valid;
  adl_fab_dat_t                               dat;

  logic            [     SetWidth-1:0]        ld_state_set;
  adl_line_state_t [      NumWays-1:0]        ld_state;
  logic            [     SetWidth-1:0]        dr_d1_state_set;
  adl_line_state_t [      NumWays-1:0]        dr_d1_state;
  logic            [     SetWidth-1:0]        snp_state_set;
  adl_line_state_t [      NumWays-1:0]        snp_state;
  logic            [      FillNum-1:0][SetWidth-1:0] fill_state_set;
  adl_line_state_t [      FillNum-1:0][ NumWays-1:0] fill_state;
  logic            [      FillNum-1:0][ LruBits-1:0] fill_lru;

  logic                                       ld_tag_gnt;
  logic            [      NumWays-1:0]        ld_tag_hit_way;
  logic            [      NumWays-1:0]        dr_tag_hit_way;
  logic                                       snp_tag_req;
  logic            [     SetWidth-1:0]        snp_tag_set;
  logic            [LineAddrWidth-1:0]        snp_tag_line;
  logic            [      NumWays-1:0]        snp_tag_hit_way;
  logic                                       snp_update_valid;
  logic            [     SetWidth-1:0]        snp_update_set;
  logic            [     WayWidth-1:0]        snp_update_way;
  adl_mesi_e                                  snp_update_state;
  logic                                       tag_starved;
  logic                                       fill_tag_rd_req;
  logic            [     SetWidth-1:0]        fill_tag_rd_set;
  logic                                       fill_tag_rd_gnt;
  logic            [      NumWays-1:0][TagWidth-1:0] fill_tag_rd_tags;
  logic                                       fill_tag_wr_req;
  logic            [     SetWidth-1:0]        fill_tag_wr_set;
  logic            [     WayWidth-1:0]        fill_tag_wr_way;
  logic            [     TagWidth-1:0]        fill_tag_wr_tag;
  adl_mesi_e                                  fill_tag_wr_state;
  logic                                       fill_tag_wr_r;
  logic                                       fill_tag_wr_gnt;
  logic                                       victim_inval_valid;
  logic            [     SetWidth-1:0]        victim_inval_set;
  logic            [     WayWidth-1:0]        victim_inval_way;
  logic                                       clean_ack_valid;
  logic            [     SetWidth-1:0]        clean_ack_set;
  logic            [     WayWidth-1:0]        clean_ack_way;
  logic            [              1:0]        tag_enables;

  logic                                       ld_miss_room1;
  logic                                       ld_miss_room2;
  logic                                       dr_miss_valid;
  adl_drain_miss_t                            dr_miss;
  logic                                       dr_miss_ready;
  logic            [      MshrIdW-1:0]        dr_miss_id;
  logic                                       fill_rsp_valid;
  adl_load_rsp_t                              fill_rsp;
  logic                                       mshr_done_valid;
  logic            [      MshrIdW-1:0]        mshr_done_id;
  logic                                       mshr_done_error;
  logic                                       dr_clean_busy;
  logic                                       dr_clean_valid;
  logic                                       dr_clean_ready;
  logic                                       fill_data_req;
  logic                                       fill_data_we;
  logic            [     WayWidth-1:0]        fill_data_way;
  logic            [DataMacroAddrWidth-1:0]   fill_data_row;
  logic            [      RowBits-1:0]        fill_data_wdata;
  logic            [LineAddrWidth-1:0]        snp_miss_line;
  logic                                       snp_wb_hit;
  logic            [        WbIdW-1:0]        snp_wb_id;
  logic                                       snp_mshr_hit;
  logic            [        WbIdW-1:0]        snp_wb_rd_id;
  logic            [     LineBits-1:0]        snp_wb_rd_data;
  logic                                       snp_wb_rd_ready;
  logic            [        WbNum-1:0]        snp_wb_hold;
  logic                                       snp_dat_valid;
  adl_fab_dat_t                               snp_dat;
  logic                                       snp_dat_ready;
  logic                                       comp_ack_valid;
  logic            [      MshrIdW-1:0]        comp_ack_id;
  logic                                       comp_ack_ready;
  logic            [     SetWidth-1:0]        victim_set;
  logic            [      NumWays-1:0]        victim_busy_ways;
  logic                                       victim_busy_any;
  logic                                       tx_miss_busy;
  logic                                       capacity_abort;
  logic                                       sig_insert_valid;
  logic            [LineAddrWidth-1:0]        sig_insert_line;
  logic                                       fill_error_event;
  logic            [    MshrBusyW-1:0]        mshr_busy;

  logic                                       snp_s2_valid;
  logic            [     SetWidth-1:0]        snp_s2_set;
  logic            [     WayWidth-1:0]        snp_s2_way;
  logic                                       snp_s2_inval;
  logic                                       conflict_valid;
  adl_cause_e                                 conflict_cause;
  logic            [LineAddrWidth-1:0]        conflict_line;
  logic                                       conflict_pending;

  logic            [              1:0]        dr_write_valid;
  logic            [              1:0][SetWidth-1:0] dr_write_set;
  logic            [              1:0][WayWidth-1:0] dr_write_way;
  logic            [              1:0]        dr_write_tx;
  logic            [      NumWays-1:0]        fill_resv_ways;
  logic            [      NumWays-1:0]        snp_resv_ways;
  logic            [              3:0]        slot_valid_q;
  logic            [              3:0][LineAddrWidth-1:0] slot_line_q;
  logic            [              3:0][WayWidth-1:0] slot_way_q;
  logic            [              3:0]        slot_tx_q;
  logic                                       snp_data_req;
  logic            [     WayWidth-1:0]        snp_data_way;
  logic                                       snp_miss_valid;
  logic                                       ld_touch_valid;
  logic            [     SetWidth-1:0]        ld_touch_set;
  logic            [     WayWidth-1:0]        ld_touch_way;
  logic                                       ld_touch_tx;

  adl_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i               (clk_i),
      .clk_rw_i            (clk_i),
      .rst_ni              (rst_ni),
      .ld_state_set_i      (ld_state_set),
      .ld_state_o          (ld_state),
      .dr_d1_state_set_i   (dr_d1_state_set),
      .dr_d1_state_o       (dr_d1_state),
      .snp_state_set_i     (snp_state_set),
      .snp_state_o         (snp_state),
      .fill_state_set_i    (fill_state_set),
      .fill_state_o        (fill_state),
      .fill_lru_o          (fill_lru),
      .ld_tag_req_i        (ld_tag_req),
      .ld_tag_set_i        (ld_tag_set),
      .ld_tag_gnt_o        (ld_tag_gnt),
      .ld_tag_line_i       (ld_tag_line),
      .ld_tag_hit_way_o    (ld_tag_hit_way),
      .ld_touch_valid_i    (ld_touch_valid),
      .ld_touch_set_i      (ld_touch_set),
      .ld_touch_way_i      (ld_touch_way),
      .ld_touch_tx_i       (ld_touch_tx),
      .dr_tag_req_i        (dr_tag_req),
      .dr_tag_set_i        (dr_tag_set),
      .dr_tag_line_i       (dr_tag_line),
      .dr_tag_hit_way_o    (dr_tag_hit_way),
      .dr_write_valid_i    (dr_write_valid),
      .dr_write_set_i      (dr_write_set),
      .dr_write_way_i      (dr_write_way),
      .dr_write_tx_i       (dr_write_tx),
      .snp_tag_req_i       (snp_tag_req),
      .snp_tag_set_i       (snp_tag_set),
      .snp_tag_line_i      (snp_tag_line),
      .snp_tag_hit_way_o   (snp_tag_hit_way),
      .snp_update_valid_i  (snp_update_valid),
      .snp_update_set_i    (snp_update_set),
      .snp_update_way_i    (snp_update_way),
      .snp_update_state_i  (snp_update_state),
      .tag_starved_o       (tag_starved),
      .fill_tag_rd_req_i   (fill_tag_rd_req),
      .fill_tag_rd_set_i   (fill_tag_rd_set),
      .fill_tag_rd_gnt_o   (fill_tag_rd_gnt),
      .fill_tag_rd_tags_o  (fill_tag_rd_tags),
      .fill_tag_wr_req_i   (fill_tag_wr_req),
      .fill_tag_wr_set_i   (fill_tag_wr_set),
      .fill_tag_wr_way_i   (fill_tag_wr_way),
      .fill_tag_wr_tag_i   (fill_tag_wr_tag),
      .fill_tag_wr_state_i (fill_tag_wr_state),
      .fill_tag_wr_r_i     (fill_tag_wr_r),
      .fill_tag_wr_gnt_o   (fill_tag_wr_gnt),
      .victim_inval_valid_i(victim_inval_valid),
      .victim_inval_set_i  (victim_inval_set),
      .victim_inval_way_i  (victim_inval_way),
      .clean_ack_valid_i   (clean_ack_valid),
      .clean_ack_set_i     (clean_ack_set),
      .clean_ack_way_i     (clean_ack_way),
      .tx_gang_clear_i     (tx_gang_clear),
      .tx_gang_inval_i     (tx_abort),
      .tag_enables_o       (tag_enables)
  );

  adl_miss #(
      .Cfg(Cfg)
  ) u_miss (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .link_up_i           (link_up),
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
      .ld_miss_valid_i     (ld_miss_valid),
      .ld_miss_i           (ld_miss),
      .ld_miss_room1_o     (ld_miss_room1),
      .ld_miss_room2_o     (ld_miss_room2),
      .dr_miss_valid_i     (dr_miss_valid),
      .dr_miss_i           (dr_miss),
      .dr_miss_ready_o     (dr_miss_ready),
      .dr_miss_id_o        (dr_miss_id),
      .fill_rsp_valid_o    (fill_rsp_valid),
      .fill_rsp_o          (fill_rsp),
      .fill_rsp_ready_i    (fill_rsp_ready),
      .mshr_done_valid_o   (mshr_done_valid),
      .mshr_done_id_o      (mshr_done_id),
      .mshr_done_error_o   (mshr_done_error),
      .sb_mshr_wait_i      (sb_mshr_wait),
      .dr_d1_valid_i       (dr_d1_valid),
      .dr_d1_line_i        (dr_d1_line),
      .dr_d1_tx_i          (dr_d1_valid && dr_d1_tx),
      .dr_clean_busy_o     (dr_clean_busy),
      .dr_clean_valid_i    (dr_clean_valid),
      .dr_clean_line_i     (dr_d1_line),
      .dr_clean_way_i      (dr_d1_way),
      .dr_clean_ready_o    (dr_clean_ready),
      .fill_tag_rd_req_o   (fill_tag_rd_req),
      .fill_tag_rd_set_o   (fill_tag_rd_set),
      .fill_tag_rd_gnt_i   (fill_tag_rd_gnt),
      .fill_tag_rd_tags_i  (fill_tag_rd_tags),
      .fill_tag_wr_req_o   (fill_tag_wr_req),
      .fill_tag_wr_set_o   (fill_tag_wr_set),
      .fill_tag_wr_way_o   (fill_tag_wr_way),
      .fill_tag_wr_tag_o   (fill_tag_wr_tag),
      .fill_tag_wr_state_o (fill_tag_wr_state),
      .fill_tag_wr_r_o     (fill_tag_wr_r),
      .fill_tag_wr_gnt_i   (fill_tag_wr_gnt),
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
      .fill_data_rdata_i   (fill_data_rdata),
      .fill_resv_ways_o    (fill_resv_ways),
      .snp_data_req_i      (snp_data_req),
      .snp_data_way_i      (snp_data_way),
      .snp_miss_valid_i    (snp_miss_valid),
      .snp_miss_line_i     (snp_miss_line),
      .snp_wb_hit_o        (snp_wb_hit),
      .snp_wb_id_o         (snp_wb_id),
      .snp_mshr_hit_o      (snp_mshr_hit),
      .snp_wb_rd_id_i      (snp_wb_rd_id),
      .snp_wb_rd_data_o    (snp_wb_rd_data),
      .snp_wb_rd_ready_o   (snp_wb_rd_ready),
      .snp_wb_hold_i       (snp_wb_hold),
      .snp_dat_valid_i     (snp_dat_valid),
      .snp_dat_i           (snp_dat),
      .snp_dat_ready_o     (snp_dat_ready),
      .comp_ack_valid_o    (comp_ack_valid),
      .comp_ack_id_o       (comp_ack_id),
      .comp_ack_ready_i    (comp_ack_ready),
      .victim_set_o        (victim_set),
      .victim_busy_ways_i  (victim_busy_ways),
      .victim_busy_any_i   (victim_busy_any),
      .tx_active_i         (tx_active),
      .tx_abort_i          (tx_abort),
      .victim_hold_i       (victim_hold),
      .tx_busy_o           (tx_miss_busy),
      .capacity_abort_o    (capacity_abort),
      .sig_insert_valid_o  (sig_insert_valid),
      .sig_insert_line_o   (sig_insert_line),
      .fill_error_event_o  (fill_error_event),
      .mshr_busy_o         (mshr_busy)
  );

  assign snp_tag_req = snp_valid_i;
  assign snp_tag_set = line_set(snp_i.addr);

  adl_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (link_up),
      .snp_valid_i       (snp_valid_i),
      .snp_i             (snp_i),
      .snp_credit_o      (snp_credit),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .rsp_credit_i      (rsp_credit_i),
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
      .snp_data_row_o    (),
      .snp_data_rdata_i  (snp_data_rdata),
      .snp_resv_ways_o   (snp_resv_ways),
      .fill_resv_ways_i  (fill_resv_ways),
      .dr_d1_valid_i     (dr_d1_valid),
      .dr_d1_line_i      (dr_d1_line),
      .dr_d1_tx_i        (dr_d1_valid && dr_d1_tx),
      .dr_q_valid_i      (slot_valid_q),
      .dr_q_line_i       (slot_line_q),
      .dr_q_tx_i         (slot_valid_q & slot_tx_q),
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

  // Reset in the first cycle, which is also the warm-start cycle below. Later
  // resets of any length are left free.
  logic [1:0] step_q = '0;
  logic       first;
  logic       warm;

  always_ff @(posedge clk_i) begin
    if (step_q != 2'd2) begin
      step_q <= step_q + 2'd1;
    end
  end

  assign first = step_q == 2'd0;
  assign warm  = step_q == 2'd1;

  fv_assume u_reset_first (.cond_i(!first || !rst_ni));

  // The watched line is picked by the solver and held, and both tag macros
  // keep the word of its set. Its set is fixed to set 0 so that the script can
  // make the line state of every other set free in every cycle. The units
  // index sets only to select flops and compare them for equality, so set 0
  // stands for any set.
  logic [LineAddrWidth-1:0] line_q;
  logic [     SetWidth-1:0] line_set_x;
  logic [     TagWidth-1:0] line_tag_x;

  always_ff @(posedge clk_i) begin
    line_q <= line_q;
  end

  assign line_set_x = line_set(line_q);
  assign line_tag_x = line_tag(line_q);

  fv_assume u_watch_set (.cond_i(line_set_x == '0));

  fv_assume u_watch_copy0 (
      .cond_i(u_tag.u_copy0.gen_64x256.u_macro.watch_addr == line_set_x)
  );
  fv_assume u_watch_copy1 (
      .cond_i(u_tag.u_copy1.gen_64x256.u_macro.watch_addr == line_set_x)
  );

  // Reset and link: once up, the link stays up until the next reset. It may
  // come up in the first cycle after reset, earlier than adl_l1 raises it.
  logic link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up;
    end
  end

  fv_assume u_link_stays (.cond_i(!link_up_q || link_up));

  // Credits and link: credits sent minus messages taken for REQ, RSP out and
  // both DAT out pools, and credits taken minus messages sent for fills,
  // WB_ACK and snoops
  logic [CountW-1:0] req_out_q;
  logic [CountW-1:0] rsp_out_q;
  logic [CountW-1:0] wb_dat_out_q;
  logic [CountW-1:0] snp_dat_out_q;
  logic [CountW-1:0] fill_held_q;
  logic [CountW-1:0] ack_held_q;
  logic [CountW-1:0] snp_held_q;
  logic              wb_beat;
  logic              snp_beat;

  assign wb_beat  = dat_valid && dat.op == DatWriteBack;
  assign snp_beat = dat_valid && dat.op == DatSnoop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_q     <= '0;
      rsp_out_q     <= '0;
      wb_dat_out_q  <= '0;
      snp_dat_out_q <= '0;
      fill_held_q   <= '0;
      ack_held_q    <= '0;
      snp_held_q    <= '0;
    end else begin
      req_out_q     <= req_out_q + CountW'(req_credit_i) - CountW'(req_valid);
      rsp_out_q     <= rsp_out_q + CountW'(rsp_credit_i) - CountW'(rsp_valid);
      wb_dat_out_q  <= wb_dat_out_q + CountW'(dat_wb_credit_i) - CountW'(wb_beat);
      snp_dat_out_q <= snp_dat_out_q + CountW'(dat_snp_credit_i) - CountW'(snp_beat);
      fill_held_q   <= fill_held_q + CountW'(fill_credit) - CountW'(fill_valid_i);
      ack_held_q    <= ack_held_q + CountW'(ack_credit) - CountW'(ack_valid_i);
      snp_held_q    <= snp_held_q + CountW'(snp_credit) - CountW'(snp_valid_i);
    end
  end

  fv_assume u_req_credit (.cond_i(!req_credit_i || (link_up && req_out_q < CountW'(HomeDepth))));
  fv_assume u_rsp_credit (.cond_i(!rsp_credit_i || (link_up && rsp_out_q < CountW'(HomeDepth))));
  fv_assume u_wb_dat_credit (
      .cond_i(!dat_wb_credit_i || (link_up && wb_dat_out_q < CountW'(HomeDepth)))
  );
  fv_assume u_snp_dat_credit (
      .cond_i(!dat_snp_credit_i || (link_up && snp_dat_out_q < CountW'(HomeDepth)))
  );
  fv_assume u_fill_credit (.cond_i(!fill_valid_i || fill_held_q != '0));
  fv_assume u_ack_credit (.cond_i(!ack_valid_i || ack_held_q != '0));
  fv_assume u_snoop_credit (.cond_i(!snp_valid_i || snp_held_q != '0));

  // Messages and Home-node guarantees: per read its line, whether it was
  // RD_UNIQUE and whether its fill has come without its COMP_ACK yet
  logic                                   read_req;
  logic                                   wb_req;
  logic                                   comp_ack;
  logic                                   snoop_rsp;
  logic [    MshrIdW-1:0]                 fill_id;
  logic [      WbIdW-1:0]                 ack_id;
  logic [     SnpIdW-1:0]                 snoop_id;
  logic [     SnpIdW-1:0]                 snoop_rsp_id;
  logic [    MshrNum-1:0]                 read_out_q;
  logic [    MshrNum-1:0]                 read_unique_q;
  logic [    MshrNum-1:0]                 read_filled_q;
  logic [    MshrNum-1:0][LineAddrWidth-1:0] read_line_q;
  logic [      WbNum-1:0]                 wb_out_q;
  logic [      WbNum-1:0]                 wb_data_q;
  logic [     SnpNum-1:0]                 snoop_out_q;
  logic [     SnpNum-1:0]                 snoop_owed_q;
  logic [     SnpNum-1:0][LineAddrWidth-1:0] snoop_line_q;

  assign read_req     = req_valid && (req.op == ReqRdShared || req.op == ReqRdUnique);
  assign wb_req       = req_valid && (req.op == ReqWrBack || req.op == ReqWrClean);
  assign comp_ack     = rsp_valid && rsp.op == RspCompAck;
  assign snoop_rsp    = rsp_valid && rsp.op == RspSnoop;
  assign fill_id      = fill_i.id[MshrIdW-1:0];
  assign ack_id       = ack_i.id[WbIdW-1:0];
  assign snoop_id     = snp_i.id[SnpIdW-1:0];
  assign snoop_rsp_id = rsp.id[SnpIdW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_q    <= '0;
      read_unique_q <= '0;
      read_filled_q <= '0;
      read_line_q   <= '0;
      wb_out_q      <= '0;
      wb_data_q     <= '0;
      snoop_out_q   <= '0;
      snoop_owed_q  <= '0;
      snoop_line_q  <= '0;
    end else begin
      for (int m = 0; m < MshrNum; m++) begin
        if (read_req && req.id == TxnIdWidth'(m)) begin
          read_out_q[m]    <= 1'b1;
          read_unique_q[m] <= req.op == ReqRdUnique;
          read_line_q[m]   <= req.addr;
        end else if (fill_valid_i && fill_id == MshrIdW'(m)) begin
          read_out_q[m] <= 1'b0;
        end
        if (fill_valid_i && fill_id == MshrIdW'(m)) begin
          read_filled_q[m] <= 1'b1;
        end else if (comp_ack && rsp.id == TxnIdWidth'(m)) begin
          read_filled_q[m] <= 1'b0;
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
      for (int s = 0; s < SnpNum; s++) begin
        if (snp_valid_i && snoop_id == SnpIdW'(s)) begin
          snoop_out_q[s]  <= 1'b1;
          snoop_line_q[s] <= snp_i.addr;
        end else if (snoop_rsp && snoop_rsp_id == SnpIdW'(s)) begin
          snoop_out_q[s] <= 1'b0;
        end
        if (snoop_rsp && snoop_rsp_id == SnpIdW'(s) && rsp.data) begin
          snoop_owed_q[s] <= 1'b1;
        end else if (snp_beat && dat.id == TxnIdWidth'(s)) begin
          snoop_owed_q[s] <= 1'b0;
        end
      end
    end
  end

  // Home-node guarantees, each line serialized: a fill never meets an open
  // snoop of its line, no snoop of a line comes with its fill or before its
  // COMP_ACK, and a snoop of a line waits for the response and data beat of
  // the one before.
  logic [MshrNum-1:0] snoop_blocked;
  logic [ SnpNum-1:0] fill_blocked;
  logic [ SnpNum-1:0] snoop_open;

  always_comb begin
    for (int m = 0; m < MshrNum; m++) begin
      snoop_blocked[m] = (read_filled_q[m] || (fill_valid_i && fill_id == MshrIdW'(m))) &&
                         read_line_q[m] == snp_i.addr;
    end
    for (int s = 0; s < SnpNum; s++) begin
      fill_blocked[s] = snoop_out_q[s] && snoop_line_q[s] == read_line_q[fill_id];
      snoop_open[s]   = (snoop_out_q[s] || snoop_owed_q[s]) && snoop_line_q[s] == snp_i.addr;
    end
  end

  fv_assume u_fill_request (
      .cond_i(!fill_valid_i || (fill_i.id < TxnIdWidth'(MshrNum) && read_out_q[fill_id]))
  );
  fv_assume u_fill_grant (
      .cond_i(!fill_valid_i || fill_i.error || fill_i.state == MesiE ||
              (fill_i.state == MesiS && !read_unique_q[fill_id]))
  );
  fv_assume u_fill_serial (.cond_i(!fill_valid_i || fill_blocked == '0));
  fv_assume u_ack_request (
      .cond_i(!ack_valid_i || (ack_i.id < TxnIdWidth'(WbNum) && wb_out_q[ack_id] &&
                               wb_data_q[ack_id]))
  );
  fv_assume u_snoop_id (
      .cond_i(!snp_valid_i || (snp_i.id < SnoopIdWidth'(SnpNum) && !snoop_out_q[snoop_id] &&
                               !snoop_owed_q[snoop_id]))
  );
  fv_assume u_snoop_serial (.cond_i(!snp_valid_i || snoop_blocked == '0));
  fv_assume u_snoop_line (.cond_i(!snp_valid_i || snoop_open == '0));

  // Monitor of the watched line at the fabric port. A fill that grants E sets
  // unique, and a fill that grants S or fails clears it, as do an SNP_RSP for
  // the line and a WR_BACK of it. WR_CLEAN leaves the block the owner.
  logic              fill_x;
  logic              snoop_x;
  logic              unique_q;
  logic [ WbNum-1:0] wb_x_q;
  logic [ WbNum-1:0] wb_owner_q;
  logic [ WbNum-1:0] wb_back_q;
  logic [SnpNum-1:0] snoop_x_q;
  logic [SnpNum-1:0] owed_x_q;
  logic [SnpNum-1:0] owed_owner_q;
  logic              wb_owner_x;
  logic              wb_back_x;

  assign fill_x  = fill_valid_i && read_line_q[fill_id] == line_q;
  assign snoop_x = snoop_rsp && snoop_x_q[snoop_rsp_id];

  always_comb begin
    wb_owner_x = 1'b0;
    wb_back_x  = 1'b0;
    for (int k = 0; k < WbNum; k++) begin
      wb_owner_x |= wb_x_q[k] && wb_owner_q[k];
      wb_back_x  |= wb_x_q[k] && wb_owner_q[k] && wb_back_q[k];
    end
  end

  // The flag keeps the value it starts with through the first reset, and the
  // warm start below ties it to the state of the line.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unique_q <= first && unique_q;
    end else if (fill_x) begin
      unique_q <= !fill_i.error && fill_i.state == MesiE;
    end else if (snoop_x || (req_valid && req.op == ReqWrBack && req.addr == line_q)) begin
      unique_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_x_q       <= '0;
      wb_owner_q   <= '0;
      wb_back_q    <= '0;
      snoop_x_q    <= '0;
      owed_x_q     <= '0;
      owed_owner_q <= '0;
    end else begin
      for (int k = 0; k < WbNum; k++) begin
        if (wb_req && req.id == TxnIdWidth'(k)) begin
          wb_x_q[k]     <= req.addr == line_q;
          wb_owner_q[k] <= unique_q;
          wb_back_q[k]  <= req.op == ReqWrBack;
        end else if (ack_valid_i && ack_id == WbIdW'(k)) begin
          wb_x_q[k] <= 1'b0;
        end
      end
      for (int s = 0; s < SnpNum; s++) begin
        if (snp_valid_i && snoop_id == SnpIdW'(s)) begin
          snoop_x_q[s] <= snp_i.addr == line_q;
        end
        if (snoop_rsp && snoop_rsp_id == SnpIdW'(s) && rsp.data) begin
          owed_x_q[s]     <= snoop_x_q[s];
          owed_owner_q[s] <= unique_q || wb_owner_x;
        end
      end
    end
  end

  // ways of the watched set that hold the line, by either tag copy
  logic      [NumWays-1:0][TagWidth-1:0] copy0_row;
  logic      [NumWays-1:0][TagWidth-1:0] copy1_row;
  adl_mesi_e [NumWays-1:0]               set_mesi;
  logic      [NumWays-1:0]               held_s;
  logic      [NumWays-1:0]               held_e;
  logic      [NumWays-1:0]               held_m;

  assign copy0_row = u_tag.u_copy0.gen_64x256.u_macro.word_q;
  assign copy1_row = u_tag.u_copy1.gen_64x256.u_macro.word_q;
  assign set_mesi  = u_tag.mesi_q[line_set_x];

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      logic tag_x;
      tag_x = copy0_row[w] == line_tag_x || copy1_row[w] == line_tag_x;
      held_s[w] = tag_x && set_mesi[w] == MesiS;
      held_e[w] = tag_x && set_mesi[w] == MesiE;
      held_m[w] = tag_x && set_mesi[w] == MesiM;
    end
  end

  // Warm start. The line-state and pseudo-LRU flops of the watched set load
  // arbitrary values in the reset cycle (abstract in the script), so a run can
  // begin with the set full. Every valid way holds its own tag in both copies,
  // and the unique flag is set for the line held E or M and clear for it held
  // S, as a run from reset leaves them once its requests have completed. The
  // empty set is one such state, so the runs from reset are kept.
  logic [NumWays-1:0] way_valid;
  logic               warm_legal;

  always_comb begin
    warm_legal = 1'b1;
    for (int w = 0; w < NumWays; w++) begin
      way_valid[w] = set_mesi[w] != MesiI;
      warm_legal &= !way_valid[w] || copy0_row[w] == copy1_row[w];
      for (int v = w + 1; v < NumWays; v++) begin
        warm_legal &= !(way_valid[w] && way_valid[v]) || copy0_row[w] != copy0_row[v];
      end
    end
    warm_legal &= ((held_e | held_m) == '0 || unique_q) && (held_s == '0 || !unique_q);
  end

  fv_assume u_warm (.cond_i(!warm || warm_legal));

  // single writer
  fv_assert p_held_unique (
      .rst_ni(rst_ni),
      .cond_i((held_e | held_m) == '0 || unique_q)
  );

  fv_assert p_writeback_unique (
      .rst_ni(rst_ni),
      .cond_i(!(wb_req && req.addr == line_q) || unique_q)
  );

  fv_assert p_snoop_data_owner (
      .rst_ni(rst_ni),
      .cond_i(!(snoop_x && rsp.data) || unique_q || wb_owner_x)
  );

  // a beat can leave in the cycle of its message
  logic              wb_beat_x;
  logic              wb_beat_owner;
  logic              wb_beat_back;
  logic              snoop_beat_x;
  logic              snoop_beat_owner;
  logic [ WbIdW-1:0] beat_wb_id;
  logic [SnpIdW-1:0] beat_snoop_id;

  assign beat_wb_id    = dat.id[WbIdW-1:0];
  assign beat_snoop_id = dat.id[SnpIdW-1:0];

  always_comb begin
    if (wb_req && req.id == dat.id) begin
      wb_beat_x     = req.addr == line_q;
      wb_beat_owner = unique_q;
      wb_beat_back  = req.op == ReqWrBack;
    end else begin
      wb_beat_x     = dat.id < TxnIdWidth'(WbNum) && wb_x_q[beat_wb_id];
      wb_beat_owner = wb_owner_q[beat_wb_id];
      wb_beat_back  = wb_back_q[beat_wb_id];
    end
    if (snoop_rsp && rsp.data && rsp.id == dat.id) begin
      snoop_beat_x     = snoop_x;
      snoop_beat_owner = unique_q || wb_owner_x;
    end else begin
      snoop_beat_x     = dat.id < TxnIdWidth'(SnpNum) && owed_x_q[beat_snoop_id];
      snoop_beat_owner = owed_owner_q[beat_snoop_id];
    end
  end

  fv_assert p_wb_beat_owner (
      .rst_ni(rst_ni),
      .cond_i(!(wb_beat && wb_beat_x) || wb_beat_owner)
  );

  fv_assert p_snoop_beat_owner (
      .rst_ni(rst_ni),
      .cond_i(!(snp_beat && snoop_beat_x) || snoop_beat_owner)
  );


  // Load pipe. A load in C1 misses only on a line that no valid way of its
  // set holds, or whose way a snoop or victim invalidate removes in that
  // cycle. A hit touches a valid way. Tags are known for the watched set only.
  logic [NumWays-1:0] load_held;
  logic [NumWays-1:0] load_kill;
  logic               load_set_x;

  assign ld_state_set = ld_miss_valid ? line_set(ld_miss.line) : ld_hit_set;
  assign load_set_x   = line_set(ld_miss.line) == line_set_x;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      load_held[w] = copy0_row[w] == line_tag(ld_miss.line) && ld_state[w].mesi != MesiI;
      load_kill[w] =
          (snp_s2_inval && snp_s2_set == ld_state_set && snp_s2_way == WayWidth'(w)) ||
          (victim_inval_valid && victim_inval_set == ld_state_set &&
           victim_inval_way == WayWidth'(w));
    end
  end

  fv_assume u_load_one (.cond_i(!(ld_miss_valid && ld_hit_valid)));
  fv_assume u_load_room (.cond_i(!ld_miss_valid || (ld_miss_room1 && ld_miss.be != '0)));
  fv_assume u_load_tx (
      .cond_i(!((ld_miss_valid && ld_miss.tx) || (ld_hit_valid && ld_hit_tx)) || tx_active)
  );
  fv_assume u_load_miss (
      .cond_i(!(ld_miss_valid && load_set_x) || (load_held & ~load_kill) == '0)
  );
  fv_assume u_load_touch (
      .cond_i(!ld_hit_valid || (ld_state[ld_hit_way].mesi != MesiI && !load_kill[ld_hit_way]))
  );

  // The rules above hold in the cycle of the hit, and the pipe reports the
  // touch to the tag from these flops in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_touch_valid <= 1'b0;
      ld_touch_set   <= '0;
      ld_touch_way   <= '0;
      ld_touch_tx    <= 1'b0;
    end else begin
      ld_touch_valid <= ld_hit_valid;
      if (ld_hit_valid) begin
        ld_touch_set <= ld_hit_set;
        ld_touch_way <= ld_hit_way;
        ld_touch_tx  <= ld_hit_tx;
      end
    end
  end

  // Drain pipe, D1. A drain miss names a line that no valid way holds, or an
  // S way that holds it as an upgrade. A clean copy is asked for by a
  // transactional drain that hits an M line with W clear and no queued drain
  // of the line. Neither is raised while the line has a write-back entry, in
  // an abort cycle, or for a way that a snoop update or victim invalidate hits
  // in that cycle.
  logic [NumWays-1:0] drain_held;
  logic [NumWays-1:0] drain_kill;
  logic               drain_set_x;
  adl_line_state_t    drain_way_state;

  assign dr_d1_state_set = line_set(dr_d1_line);
  assign drain_set_x     = dr_d1_state_set == line_set_x;
  assign drain_way_state = dr_d1_state[dr_d1_way];
  assign dr_miss_valid   = dr_d1_valid && dr_d1_miss;
  assign dr_clean_valid  = dr_d1_valid && dr_d1_clean;
  assign dr_miss.line    = dr_d1_line;
  assign dr_miss.upgrade = dr_d1_upgrade;
  assign dr_miss.way     = dr_d1_way;
  assign dr_miss.tx      = dr_d1_tx;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      drain_held[w] = copy1_row[w] == line_tag(dr_d1_line) && dr_d1_state[w].mesi != MesiI;
      drain_kill[w] =
          (snp_s2_valid && snp_s2_set == dr_d1_state_set && snp_s2_way == WayWidth'(w)) ||
          (victim_inval_valid && victim_inval_set == dr_d1_state_set &&
           victim_inval_way == WayWidth'(w));
    end
  end

  // one outcome per D1 pass
  logic d1_go;
  logic line_queued;

  assign d1_go = dr_d1_valid && dr_d1_go;

  always_comb begin
    line_queued = 1'b0;
    for (int s = 0; s < 4; s++) begin
      line_queued |= slot_valid_q[s] && slot_line_q[s] == dr_d1_line;
    end
  end

  fv_assume u_drain_one (
      .cond_i(!(dr_d1_miss && dr_d1_clean) && !(dr_d1_go && (dr_d1_miss || dr_d1_clean)))
  );
  fv_assume u_drain_tx (.cond_i(!(dr_d1_valid && dr_d1_tx) || tx_active));
  fv_assume u_drain_free (
      .cond_i(!(dr_miss_valid || dr_clean_valid || d1_go) || (!dr_clean_busy && !tx_abort))
  );
  fv_assume u_drain_upgrade (
      .cond_i(!(dr_miss_valid && dr_d1_upgrade) ||
              (drain_way_state.mesi == MesiS && !drain_kill[dr_d1_way] &&
               (!drain_set_x || drain_held[dr_d1_way])))
  );
  fv_assume u_drain_miss (
      .cond_i(!(dr_miss_valid && !dr_d1_upgrade && drain_set_x) || drain_held == '0)
  );
  fv_assume u_drain_clean (
      .cond_i(!dr_clean_valid ||
              (dr_d1_tx && drain_way_state.mesi == MesiM && !drain_way_state.w &&
               !drain_kill[dr_d1_way] && (!drain_set_x || drain_held[dr_d1_way]) &&
               !line_queued))
  );

  // D1 hit. The entry takes the lowest free slot of the drain queue. Its way
  // is E, or M with W set for a transactional drain, and W is clear for a
  // plain one.
  fv_assume u_drain_go (
      .cond_i(!d1_go ||
              (slot_valid_q != 4'hf && !drain_kill[dr_d1_way] &&
               (drain_way_state.mesi == MesiE || drain_way_state.mesi == MesiM) &&
               (dr_d1_tx ? (drain_way_state.mesi == MesiE || drain_way_state.w)
                         : !drain_way_state.w) &&
               (!drain_set_x || drain_held[dr_d1_way])))
  );

  // Drain queue. A slot is cancelled by an abort, or by a snoop update, victim
  // invalidate or fill tag write of its set and way, and leaves with its
  // write. The two write ports take different valid slots on different ways.
  // A write needs its way E or M, never an M way with W clear for a
  // transactional store, and is never granted in a cycle with one of those
  // events or a clean acknowledge on its way.
  logic [3:0] slot_event;
  logic [3:0] slot_written;
  logic [3:0] slot_free;
  logic [3:0] slot_alloc;

  assign slot_free = ~slot_valid_q;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      logic [SetWidth-1:0] set;
      set = line_set(slot_line_q[s]);
      slot_event[s] =
          (snp_s2_valid && snp_s2_set == set && snp_s2_way == slot_way_q[s]) ||
          (victim_inval_valid && victim_inval_set == set && victim_inval_way == slot_way_q[s]) ||
          (fill_tag_wr_req && fill_tag_wr_gnt && fill_tag_wr_set == set &&
           fill_tag_wr_way == slot_way_q[s]);
      slot_written[s] = (dr_write_pick[0] && dr_write_slot[0] == 2'(s)) ||
                        (dr_write_pick[1] && dr_write_slot[1] == 2'(s));
      slot_alloc[s] = d1_go && slot_free[s] && (slot_free & ((4'b1 << s) - 4'b1)) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_line_q  <= '0;
      slot_way_q   <= '0;
      slot_tx_q    <= '0;
    end else begin
      for (int s = 0; s < 4; s++) begin
        if (slot_alloc[s]) begin
          slot_valid_q[s] <= 1'b1;
          slot_line_q[s]  <= dr_d1_line;
          slot_way_q[s]   <= dr_d1_way;
          slot_tx_q[s]    <= dr_d1_tx;
        end else if (tx_abort || slot_event[s] || slot_written[s]) begin
          slot_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  logic [1:0] write_ok;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      adl_mesi_e mesi;
      logic      w;
      dr_write_valid[p] = dr_write_pick[p];
      dr_write_set[p]   = line_set(slot_line_q[dr_write_slot[p]]);
      dr_write_way[p]   = slot_way_q[dr_write_slot[p]];
      dr_write_tx[p]    = slot_tx_q[dr_write_slot[p]];
      mesi = u_tag.mesi_q[dr_write_set[p]][dr_write_way[p]];
      w    = u_tag.w_q[dr_write_set[p]][dr_write_way[p]];
      write_ok[p] =
          slot_valid_q[dr_write_slot[p]] && !slot_event[dr_write_slot[p]] && !tx_abort &&
          (mesi == MesiE || mesi == MesiM) && !(dr_write_tx[p] && mesi == MesiM && !w) &&
          (!dr_write_tx[p] || tx_active) &&
          !fill_resv_ways[dr_write_way[p]] && !snp_resv_ways[dr_write_way[p]] &&
          !(clean_ack_valid && clean_ack_set == dr_write_set[p] &&
            clean_ack_way == dr_write_way[p]);
    end
  end

  fv_assume u_write_owned (.cond_i((~dr_write_pick | write_ok) == '1));
  fv_assume u_write_apart (
      .cond_i(!(&dr_write_pick) ||
              (dr_write_slot[0] != dr_write_slot[1] && dr_write_way[0] != dr_write_way[1]))
  );

  // A snoop that takes the line before its WR_CLEAN or WR_BACK has left
  // leaves that message going out without ownership, which breaks
  // p_writeback_unique. The interface lets the home node drop such data, and
  // the race covers show both cases. The clean copy case comes early, so the
  // proof leaves it out: no snoop of the watched line is accepted from the
  // cycle its clean copy is taken until the WB_ACK of its WR_CLEAN, and no
  // clean copy of it is taken while a snoop of it is open.
  logic clean_take_x;
  logic clean_open_q;
  logic snoop_open_x;

  assign clean_take_x = dr_clean_valid && dr_clean_ready && !tx_abort && dr_d1_line == line_q;
  assign snoop_open_x = (snoop_out_q & snoop_x_q) != '0 || (snp_valid_i && snp_i.addr == line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_open_q <= 1'b0;
    end else if (clean_take_x) begin
      clean_open_q <= 1'b1;
    end else if (ack_valid_i && wb_x_q[ack_id] && !wb_back_q[ack_id]) begin
      clean_open_q <= 1'b0;
    end
  end

  if (!Race) begin : gen_no_clean_race
    fv_assume u_clean_snoop (
        .cond_i(!(snp_valid_i && snp_i.addr == line_q && (clean_open_q || clean_take_x)))
    );
    fv_assume u_snoop_clean (.cond_i(!(dr_clean_valid && dr_d1_line == line_q && snoop_open_x)));
  end

  // transaction control: at most one of abort, first and second commit cycle
  fv_assume u_tx_edges (
      .cond_i(!(tx_abort && tx_commit) && !(tx_abort && tx_gang_clear) &&
              !(tx_commit && tx_gang_clear))
  );

  // reach of the proof
  logic held_m_q;

  always_ff @(posedge clk_i) begin
    held_m_q <= held_m != '0;
  end

  if (!Race) begin : gen_reach
    fv_cover c_goes_m (
        .rst_ni(rst_ni),
        .cond_i(!warm && !first && held_m != '0 && !held_m_q)
    );

    fv_cover c_snoop_downgrade (
        .rst_ni(rst_ni),
        .cond_i(snoop_x && rsp.data && rsp.state == MesiS)
    );

    fv_cover c_writeback_beat (
        .rst_ni(rst_ni),
        .cond_i(wb_beat && wb_beat_x && wb_beat_back)
    );

    fv_cover c_snoop_writeback (
        .rst_ni(rst_ni),
        .cond_i(snoop_x && rsp.data && !unique_q && wb_back_x)
    );

    fv_cover c_snoop_beat (
        .rst_ni(rst_ni),
        .cond_i(snp_beat && snoop_beat_x)
    );
  end else begin : gen_race
    fv_cover c_clean_after_snoop (
        .rst_ni(rst_ni),
        .cond_i(wb_req && req.op == ReqWrClean && req.addr == line_q && !unique_q)
    );

    fv_cover c_writeback_after_snoop (
        .rst_ni(rst_ni),
        .cond_i(wb_req && req.op == ReqWrBack && req.addr == line_q && !unique_q)
    );
  end

endmodule
