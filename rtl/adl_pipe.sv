module adl_pipe
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type load_req_t = adl_load_req_t,
    parameter type load_rsp_t = adl_load_rsp_t,
    parameter type store_req_t = adl_store_req_t,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned QueueSlots = 4,
    localparam int unsigned StoreDropW = $clog2(Cfg.StoreBufferEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // core loads
    input  logic      ld_req_valid_i,
    output logic      ld_req_ready_o,
    input  load_req_t ld_req_i,
    output logic      ld_rsp_valid_o,
    output load_rsp_t ld_rsp_o,

    // core stores
    input  logic       st_req_valid_i,
    output logic       st_req_ready_o,
    input  store_req_t st_req_i,

    // line state of the c1 and d1 sets
    output logic            [SetWidth-1:0] ld_state_set_o,
    input  adl_line_state_t [ NumWays-1:0] ld_state_i,
    output logic            [SetWidth-1:0] dr_d1_state_set_o,
    input  adl_line_state_t [ NumWays-1:0] dr_d1_state_i,

    // tag copy 0
    output logic                     ld_tag_req_o,
    output logic [     SetWidth-1:0] ld_tag_set_o,
    input  logic                     ld_tag_gnt_i,
    output logic [LineAddrWidth-1:0] ld_tag_line_o,
    input  logic [      NumWays-1:0] ld_tag_hit_way_i,
    output logic                     ld_touch_valid_o,
    output logic [     SetWidth-1:0] ld_touch_set_o,
    output logic [     WayWidth-1:0] ld_touch_way_o,
    output logic                     ld_touch_tx_o,

    // tag copy 1
    output logic                          dr_tag_req_o,
    output logic [          SetWidth-1:0] dr_tag_set_o,
    input  logic                          snp_tag_req_i,
    input  logic                          fill_tag_wr_req_i,
    input  logic                          fill_tag_rd_req_i,
    output logic [     LineAddrWidth-1:0] dr_tag_line_o,
    input  logic [           NumWays-1:0] dr_tag_hit_way_i,
    output logic [                   1:0] dr_write_valid_o,
    output logic [1:0][       SetWidth-1:0] dr_write_set_o,
    output logic [1:0][       WayWidth-1:0] dr_write_way_o,
    output logic [                   1:0] dr_write_tx_o,

    // data array
    input  logic [           NumWays-1:0]        snp_resv_ways_i,
    input  logic [           NumWays-1:0]        fill_resv_ways_i,
    output logic                                 ld_data_req_o,
    output logic [          WayWidth-1:0]        ld_data_way_o,
    output logic [DataMacroAddrWidth-1:0]        ld_data_row_o,
    input  logic [           RowBits-1:0]        ld_data_rdata_i,
    output logic                                 ld_data_urgent_o,
    output logic [                   1:0]        dr_data_rd_req_o,
    output logic [1:0][        WayWidth-1:0]     dr_data_rd_way_o,
    output logic [1:0][DataMacroAddrWidth-1:0]   dr_data_rd_row_o,
    output logic [                   1:0]        dr_data_rd_urgent_o,
    input  logic [1:0][         RowBits-1:0]     dr_data_rdata_i,
    output logic [                   1:0]        dr_data_wr_req_o,
    output logic [1:0][        WayWidth-1:0]     dr_data_wr_way_o,
    output logic [1:0][DataMacroAddrWidth-1:0]   dr_data_wr_row_o,
    output logic [1:0][         RowBits-1:0]     dr_data_wdata_o,
    output logic [                   1:0]        dr_data_wr_urgent_o,
    output logic                                 dr_data_pressure_o,

    // miss unit
    output logic                                  ld_miss_valid_o,
    output adl_load_miss_t                        ld_miss_o,
    input  logic                                  ld_miss_room1_i,
    input  logic                                  ld_miss_room2_i,
    output logic                                  dr_miss_valid_o,
    output adl_drain_miss_t                       dr_miss_o,
    input  logic                                  dr_miss_ready_i,
    input  logic            [        MshrIdW-1:0] dr_miss_id_i,
    input  logic                                  fill_rsp_valid_i,
    input  load_rsp_t                             fill_rsp_i,
    output logic                                  fill_rsp_ready_o,
    input  logic                                  mshr_done_valid_i,
    input  logic            [        MshrIdW-1:0] mshr_done_id_i,
    input  logic                                  mshr_done_error_i,
    output logic            [Cfg.MshrEntries-1:0] sb_mshr_wait_o,

    // clean copies
    input  logic                     dr_clean_busy_i,
    output logic                     dr_clean_valid_o,
    output logic [LineAddrWidth-1:0] dr_clean_line_o,
    output logic [     WayWidth-1:0] dr_clean_way_o,
    input  logic                     dr_clean_ready_i,

    // snoop unit
    output logic                     dr_d1_valid_o,
    output logic [LineAddrWidth-1:0] dr_d1_line_o,
    output logic                     dr_d1_tx_o,
    output logic [QueueSlots-1:0]                    dr_q_valid_o,
    output logic [QueueSlots-1:0][LineAddrWidth-1:0] dr_q_line_o,
    output logic [QueueSlots-1:0]                    dr_q_tx_o,
    output logic                     ld_c1_tx_valid_o,
    output logic [LineAddrWidth-1:0] ld_c1_line_o,
    output logic                     ld_c2_tx_valid_o,
    output logic [LineAddrWidth-1:0] ld_c2_line_o,
    input  logic                     snp_s2_valid_i,
    input  logic [     SetWidth-1:0] snp_s2_set_i,
    input  logic [     WayWidth-1:0] snp_s2_way_i,
    input  logic                     snp_s2_inval_i,

    // victim invalidate and fill install
    input logic                victim_inval_valid_i,
    input logic [SetWidth-1:0] victim_inval_set_i,
    input logic [WayWidth-1:0] victim_inval_way_i,
    input logic                fill_inst_valid_i,
    input logic [SetWidth-1:0] fill_inst_set_i,
    input logic [WayWidth-1:0] fill_inst_way_i,

    // transaction control
    input  logic tx_active_i,
    input  logic tx_aborted_i,
    input  logic tx_abort_i,
    input  logic drain_req_i,
    output logic sb_empty_o,
    output logic tx_busy_o,

    // events
    output logic                  ld_accept_o,
    output logic                  st_accept_o,
    output logic [StoreDropW-1:0] store_drops_o
);

  localparam int unsigned Entries = Cfg.StoreBufferEntries;
  localparam int unsigned EntryIdWidth = $clog2(Cfg.StoreBufferEntries);
  localparam int unsigned RowAddrWidth = DwAddrWidth - 1;

  // load pipe and store buffer
  logic                                      search_valid;
  logic [ DwAddrWidth-1:0]                   search_addr;
  logic [     DwBytes-1:0]                   search_mask;
  logic [      DwBits-1:0]                   search_data;
  logic                                      write_valid;
  logic [     Entries-1:0]                   write_entry;
  logic [RowAddrWidth-1:0]                   write_row;
  logic [     Entries-1:0]                   drain_block;
  logic                                      ld_tx_busy;

  // drain pipe and store buffer
  logic                                      pick_ready;
  logic                                      pick_valid;
  logic [EntryIdWidth-1:0]                   pick_entry;
  logic [     Entries-1:0][RowAddrWidth-1:0] entry_row;
  logic [     Entries-1:0][    RowBytes-1:0] entry_mask;
  logic [     Entries-1:0][     RowBits-1:0] entry_data;
  logic [     Entries-1:0]                   entry_tx;
  logic                                      pressure;
  logic                                      ld_data_gnt;
  logic                                      d1_release;
  logic [EntryIdWidth-1:0]                   d1_release_entry;
  logic                                      d1_release_wait;
  logic [     MshrIdW-1:0]                   d1_release_mshr;
  logic                                      d1_release_rest;
  logic [     Entries-1:0]                   queue_free;
  logic [     Entries-1:0]                   queue_retry;
  logic [     Entries-1:0]                   queue_held;
  logic                                      sb_empty;
  logic                                      sb_tx_busy;
  logic                                      drain_busy;

  adl_pipe_load #(
      .Cfg       (Cfg),
      .load_req_t(load_req_t),
      .load_rsp_t(load_rsp_t)
  ) u_load (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ld_req_valid_i      (ld_req_valid_i),
      .ld_req_ready_o      (ld_req_ready_o),
      .ld_req_i            (ld_req_i),
      .ld_rsp_valid_o      (ld_rsp_valid_o),
      .ld_rsp_o            (ld_rsp_o),
      .ld_accept_o         (ld_accept_o),
      .ld_state_set_o      (ld_state_set_o),
      .ld_state_i          (ld_state_i),
      .ld_tag_req_o        (ld_tag_req_o),
      .ld_tag_set_o        (ld_tag_set_o),
      .ld_tag_gnt_i        (ld_tag_gnt_i),
      .ld_tag_line_o       (ld_tag_line_o),
      .ld_tag_hit_way_i    (ld_tag_hit_way_i),
      .ld_touch_valid_o    (ld_touch_valid_o),
      .ld_touch_set_o      (ld_touch_set_o),
      .ld_touch_way_o      (ld_touch_way_o),
      .ld_touch_tx_o       (ld_touch_tx_o),
      .ld_data_req_o       (ld_data_req_o),
      .ld_data_way_o       (ld_data_way_o),
      .ld_data_row_o       (ld_data_row_o),
      .ld_data_gnt_i       (ld_data_gnt),
      .ld_data_rdata_i     (ld_data_rdata_i),
      .ld_data_urgent_o    (ld_data_urgent_o),
      .ld_miss_valid_o     (ld_miss_valid_o),
      .ld_miss_o           (ld_miss_o),
      .ld_miss_room1_i     (ld_miss_room1_i),
      .ld_miss_room2_i     (ld_miss_room2_i),
      .fill_rsp_valid_i    (fill_rsp_valid_i),
      .fill_rsp_i          (fill_rsp_i),
      .fill_rsp_ready_o    (fill_rsp_ready_o),
      .ld_c1_tx_valid_o    (ld_c1_tx_valid_o),
      .ld_c1_line_o        (ld_c1_line_o),
      .ld_c2_tx_valid_o    (ld_c2_tx_valid_o),
      .ld_c2_line_o        (ld_c2_line_o),
      .snp_s2_set_i        (snp_s2_set_i),
      .snp_s2_way_i        (snp_s2_way_i),
      .snp_s2_inval_i      (snp_s2_inval_i),
      .victim_inval_valid_i(victim_inval_valid_i),
      .victim_inval_set_i  (victim_inval_set_i),
      .victim_inval_way_i  (victim_inval_way_i),
      .tx_active_i         (tx_active_i),
      .tx_aborted_i        (tx_aborted_i),
      .tx_abort_i          (tx_abort_i),
      .tx_busy_o           (ld_tx_busy),
      .search_valid_o      (search_valid),
      .search_addr_o       (search_addr),
      .search_mask_i       (search_mask),
      .search_data_i       (search_data),
      .write_valid_i       (write_valid),
      .write_entry_i       (write_entry),
      .write_row_i         (write_row),
      .drain_block_o       (drain_block)
  );

  adl_pipe_sbuf #(
      .Cfg        (Cfg),
      .store_req_t(store_req_t)
  ) u_sbuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .st_req_valid_i    (st_req_valid_i),
      .st_req_ready_o    (st_req_ready_o),
      .st_req_i          (st_req_i),
      .st_accept_o       (st_accept_o),
      .tx_active_i       (tx_active_i),
      .tx_aborted_i      (tx_aborted_i),
      .tx_abort_i        (tx_abort_i),
      .drain_req_i       (drain_req_i),
      .search_valid_i    (search_valid),
      .search_addr_i     (search_addr),
      .search_mask_o     (search_mask),
      .search_data_o     (search_data),
      .write_valid_o     (write_valid),
      .write_entry_o     (write_entry),
      .write_row_o       (write_row),
      .drain_block_i     (drain_block),
      .pick_ready_i      (pick_ready),
      .pick_valid_o      (pick_valid),
      .pick_entry_o      (pick_entry),
      .entry_row_o       (entry_row),
      .entry_mask_o      (entry_mask),
      .entry_data_o      (entry_data),
      .entry_tx_o        (entry_tx),
      .d1_release_i      (d1_release),
      .d1_release_entry_i(d1_release_entry),
      .d1_release_wait_i (d1_release_wait),
      .d1_release_mshr_i (d1_release_mshr),
      .d1_release_rest_i (d1_release_rest),
      .queue_free_i      (queue_free),
      .queue_retry_i     (queue_retry),
      .queue_held_i      (queue_held),
      .mshr_done_valid_i (mshr_done_valid_i),
      .mshr_done_id_i    (mshr_done_id_i),
      .mshr_done_error_i (mshr_done_error_i),
      .mshr_wait_o       (sb_mshr_wait_o),
      .drop_count_o      (store_drops_o),
      .pressure_o        (pressure),
      .empty_o           (sb_empty),
      .tx_busy_o         (sb_tx_busy)
  );

  adl_pipe_drain #(
      .Cfg(Cfg)
  ) u_drain (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pick_ready_o        (pick_ready),
      .pick_valid_i        (pick_valid),
      .pick_entry_i        (pick_entry),
      .entry_row_i         (entry_row),
      .entry_mask_i        (entry_mask),
      .entry_data_i        (entry_data),
      .entry_tx_i          (entry_tx),
      .d1_release_o        (d1_release),
      .d1_release_entry_o  (d1_release_entry),
      .d1_release_wait_o   (d1_release_wait),
      .d1_release_mshr_o   (d1_release_mshr),
      .d1_release_rest_o   (d1_release_rest),
      .queue_free_o        (queue_free),
      .queue_retry_o       (queue_retry),
      .queue_held_o        (queue_held),
      .pressure_i          (pressure),
      .dr_d1_state_set_o   (dr_d1_state_set_o),
      .dr_d1_state_i       (dr_d1_state_i),
      .dr_tag_req_o        (dr_tag_req_o),
      .dr_tag_set_o        (dr_tag_set_o),
      .snp_tag_req_i       (snp_tag_req_i),
      .fill_tag_wr_req_i   (fill_tag_wr_req_i),
      .fill_tag_rd_req_i   (fill_tag_rd_req_i),
      .dr_tag_line_o       (dr_tag_line_o),
      .dr_tag_hit_way_i    (dr_tag_hit_way_i),
      .dr_write_valid_o    (dr_write_valid_o),
      .dr_write_set_o      (dr_write_set_o),
      .dr_write_way_o      (dr_write_way_o),
      .dr_write_tx_o       (dr_write_tx_o),
      .snp_resv_ways_i     (snp_resv_ways_i),
      .fill_resv_ways_i    (fill_resv_ways_i),
      .ld_data_req_i       (ld_data_req_o),
      .ld_data_way_i       (ld_data_way_o),
      .ld_data_urgent_i    (ld_data_urgent_o),
      .ld_data_gnt_o       (ld_data_gnt),
      .dr_data_rd_req_o    (dr_data_rd_req_o),
      .dr_data_rd_way_o    (dr_data_rd_way_o),
      .dr_data_rd_row_o    (dr_data_rd_row_o),
      .dr_data_rd_urgent_o (dr_data_rd_urgent_o),
      .dr_data_rdata_i     (dr_data_rdata_i),
      .dr_data_wr_req_o    (dr_data_wr_req_o),
      .dr_data_wr_way_o    (dr_data_wr_way_o),
      .dr_data_wr_row_o    (dr_data_wr_row_o),
      .dr_data_wdata_o     (dr_data_wdata_o),
      .dr_data_wr_urgent_o (dr_data_wr_urgent_o),
      .dr_data_pressure_o  (dr_data_pressure_o),
      .dr_miss_valid_o     (dr_miss_valid_o),
      .dr_miss_o           (dr_miss_o),
      .dr_miss_ready_i     (dr_miss_ready_i),
      .dr_miss_id_i        (dr_miss_id_i),
      .dr_clean_busy_i     (dr_clean_busy_i),
      .dr_clean_valid_o    (dr_clean_valid_o),
      .dr_clean_line_o     (dr_clean_line_o),
      .dr_clean_way_o      (dr_clean_way_o),
      .dr_clean_ready_i    (dr_clean_ready_i),
      .dr_d1_valid_o       (dr_d1_valid_o),
      .dr_d1_line_o        (dr_d1_line_o),
      .dr_d1_tx_o          (dr_d1_tx_o),
      .dr_q_valid_o        (dr_q_valid_o),
      .dr_q_line_o         (dr_q_line_o),
      .dr_q_tx_o           (dr_q_tx_o),
      .snp_s2_valid_i      (snp_s2_valid_i),
      .snp_s2_set_i        (snp_s2_set_i),
      .snp_s2_way_i        (snp_s2_way_i),
      .victim_inval_valid_i(victim_inval_valid_i),
      .victim_inval_set_i  (victim_inval_set_i),
      .victim_inval_way_i  (victim_inval_way_i),
      .fill_inst_valid_i   (fill_inst_valid_i),
      .fill_inst_set_i     (fill_inst_set_i),
      .fill_inst_way_i     (fill_inst_way_i),
      .tx_abort_i          (tx_abort_i),
      .busy_o              (drain_busy)
  );

  assign sb_empty_o = sb_empty & ~drain_busy;
  assign tx_busy_o  = sb_tx_busy | ld_tx_busy;

  // assertions
  a_drain_entries_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_busy |-> !sb_empty)
  else $error("drain stage holds a free entry");

  a_abort_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i |=> sb_empty_o)
  else $error("store buffer or drain stages not empty after the abort");

  a_empty_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({sb_empty_o, tx_busy_o}))
  else $error("store buffer status unknown");

endmodule
