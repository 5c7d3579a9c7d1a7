module adl_miss_fill
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type fab_fill_t = adl_fab_fill_t,
    localparam int unsigned MshrNum = Cfg.MshrEntries,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbNum = Cfg.WriteBackEntries,
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries),
    localparam int unsigned FillNum = Cfg.FillBufferEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // fabric DAT in
    input  logic      fill_valid_i,
    input  fab_fill_t fill_i,
    output logic      fb_free_o,

    // line state and pseudo-lru of the set of each fill buffer
    output logic            [FillNum-1:0][SetWidth-1:0] fill_state_set_o,
    input  adl_line_state_t [FillNum-1:0][ NumWays-1:0] fill_state_i,
    input  logic            [FillNum-1:0][ LruBits-1:0] fill_lru_i,

    // mshr state
    input  logic [ MshrNum-1:0]                    mshr_valid_i,
    input  logic [ MshrNum-1:0][LineAddrWidth-1:0] mshr_line_i,
    input  logic [ MshrNum-1:0]                    mshr_req_sent_i,
    input  logic [ MshrNum-1:0]                    mshr_unique_i,
    input  logic [ MshrNum-1:0]                    mshr_upgrade_i,
    input  logic [ MshrNum-1:0]                    mshr_rsv_valid_i,
    input  logic [ MshrNum-1:0][     WayWidth-1:0] mshr_rsv_way_i,
    input  logic [ MshrNum-1:0]                    mshr_store_i,
    input  logic [ MshrNum-1:0]                    mshr_txld_now_i,
    input  logic [ MshrNum-1:0]                    mshr_txst_i,
    input  logic [ MshrNum-1:0]                    mshr_waiting_i,
    output logic                                   rsv_valid_o,
    output logic [ MshrIdW-1:0]                    rsv_id_o,
    output logic [WayWidth-1:0]                    rsv_way_o,
    output logic                                   install_valid_o,
    output logic [ MshrIdW-1:0]                    install_id_o,
    output logic                                   free_valid_o,
    output logic [ MshrIdW-1:0]                    free_id_o,

    // upgrade guard for the drain pipe
    input  logic [LineAddrWidth-1:0] dr_line_i,
    input  logic                     dr_upgrade_i,
    input  logic [     WayWidth-1:0] dr_way_i,
    output logic                     dr_block_o,

    // fill buffers seen by the load-wait pool
    output logic [FillNum-1:0]               fb_valid_o,
    output logic [FillNum-1:0][ MshrIdW-1:0] fb_mshr_o,
    output logic [FillNum-1:0]               fb_error_o,
    output logic [FillNum-1:0][LineBits-1:0] fb_data_o,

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

    // data unit
    output logic                          fill_data_req_o,
    output logic                          fill_data_we_o,
    output logic [          WayWidth-1:0] fill_data_way_o,
    output logic [DataMacroAddrWidth-1:0] fill_data_row_o,
    output logic [           RowBits-1:0] fill_data_wdata_o,
    output logic [           NumWays-1:0] fill_resv_ways_o,
    input  logic                          snp_data_req_i,
    input  logic [          WayWidth-1:0] snp_data_way_i,
    input  logic                          snp_miss_valid_i,
    input  logic [     LineAddrWidth-1:0] snp_miss_line_i,

    // write-back buffer
    input  logic                     wb_free_avail_i,
    input  logic [        WbIdW-1:0] wb_alloc_idx_i,
    output logic                     wb_alloc_valid_o,
    output logic [LineAddrWidth-1:0] wb_alloc_line_o,
    output logic                     wb_alloc_clean_o,
    output logic                     wb_row_valid_o,
    output logic [        WbIdW-1:0] wb_row_idx_o,
    output logic [  RowSelWidth-1:0] wb_row_sel_o,

    // clean copies in the write-back buffer
    input  logic [        WbNum-1:0]                    wb_copy_pending_i,
    input  logic [        WbNum-1:0][     WayWidth-1:0] wb_copy_way_i,
    input  logic [        WbNum-1:0][LineAddrWidth-1:0] wb_line_i,
    input  logic [LineAddrWidth-1:0]                    dr_clean_line_i,
    input  logic [     WayWidth-1:0]                    dr_clean_way_i,
    output logic                                        victim_wants_o,
    output logic                                        copy_block_o,
    input  logic                                        copy_rd_req_i,
    input  logic [        WbIdW-1:0]                    copy_rd_idx_i,
    input  logic [     SetWidth-1:0]                    copy_rd_set_i,
    input  logic [     WayWidth-1:0]                    copy_rd_way_i,

    // snoop unit
    output logic [SetWidth-1:0] victim_set_o,
    input  logic [ NumWays-1:0] victim_busy_ways_i,
    input  logic                victim_busy_any_i,
    output logic                comp_ack_valid_o,
    output logic [ MshrIdW-1:0] comp_ack_id_o,
    input  logic                comp_ack_ready_i,

    // pipe
    output logic               mshr_done_valid_o,
    output logic [MshrIdW-1:0] mshr_done_id_o,
    output logic               mshr_done_error_o,
    input  logic [MshrNum-1:0] sb_mshr_wait_i,

    // transactions, signature, registers
    input  logic                     victim_hold_i,
    input  logic                     tx_abort_i,
    output logic                     capacity_abort_o,
    output logic                     sig_insert_valid_o,
    output logic [LineAddrWidth-1:0] sig_insert_line_o,
    output logic                     fill_error_event_o
);

  localparam int unsigned FillIdW = (FillNum > 1) ? $clog2(FillNum) : 1;

  typedef enum logic [1:0] {
    VictimEvict = 2'd0,
    VictimJudge = 2'd1,
    VictimCopy  = 2'd2,
    VictimWrite = 2'd3
  } victim_phase_e;

  function automatic logic [FillIdW-1:0] lowest_fill(input logic [FillNum-1:0] vec);
    lowest_fill = '0;
    for (int i = FillNum - 1; i >= 0; i--) begin
      if (vec[i]) lowest_fill = FillIdW'(i);
    end
  endfunction

  // oldest fill buffer of a mask: none of the others in the mask is older
  function automatic logic [FillIdW-1:0] oldest_fill(input logic [FillNum-1:0] vec,
                                                     input logic [FillNum-1:0][FillNum-1:0] older);
    logic younger;
    oldest_fill = '0;
    for (int i = 0; i < FillNum; i++) begin
      younger = 1'b0;
      for (int j = 0; j < FillNum; j++) begin
        if (vec[j] && older[j][i]) younger = 1'b1;
      end
      if (vec[i] && !younger) oldest_fill = FillIdW'(i);
    end
  endfunction

  // fill buffers
  logic          [    FillNum-1:0]               fb_valid_q;
  logic          [    FillNum-1:0][ MshrIdW-1:0] fb_mshr_q;
  adl_mesi_e     [    FillNum-1:0]               fb_state_q;
  logic          [    FillNum-1:0]               fb_error_q;
  logic          [    FillNum-1:0][LineBits-1:0] fb_data_q;
  logic          [    FillNum-1:0][SetWidth-1:0] fb_set_q;
  logic          [    FillNum-1:0][ FillNum-1:0] fb_older_q;
  logic          [    FillNum-1:0]               fb_chosen_q;
  logic          [    FillNum-1:0][WayWidth-1:0] fb_way_q;
  logic          [    FillNum-1:0]               fb_evicted_q;
  logic          [    FillNum-1:0]               fb_rows_done_q;
  logic          [    FillNum-1:0]               fb_tag_read_q;
  logic          [    FillNum-1:0]               fb_installed_q;
  logic          [    FillNum-1:0]               fb_acked_q;

  // second tag write of an install that missed a mark
  logic                                          rw_pend_q;
  logic                                          rw_read_q;
  logic          [   SetWidth-1:0]               tw_set_q;
  logic          [    FillIdW-1:0]               rw_fb_q;

  // next state of the fields that decide victim_set and the tag write
  logic          [    FillNum-1:0]               valid_d;
  logic          [    FillNum-1:0]               error_d;
  logic          [    FillNum-1:0]               chosen_d;
  logic          [    FillNum-1:0]               rows_done_d;
  logic          [    FillNum-1:0][SetWidth-1:0] set_d;
  logic          [    FillNum-1:0][ FillNum-1:0] older_d;

  // victim engine
  victim_phase_e                                 phase_q;
  logic          [RowSelWidth-1:0]               row_q;
  logic          [      WbIdW-1:0]               wb_idx_q;
  logic                                          capture_q;
  logic          [      WbIdW-1:0]               capture_idx_q;
  logic          [RowSelWidth-1:0]               capture_row_q;
  logic                                          capacity_q;
  logic                                          error_abort_q;

  // arrival
  logic          [    FillIdW-1:0]               arrive_fb;
  logic          [    MshrIdW-1:0]               arrive_mshr;

  assign arrive_fb   = lowest_fill(~fb_valid_q);
  assign arrive_mshr = fill_i.id[MshrIdW-1:0];

  // victim choice, one fill buffer a cycle in arrival order
  logic [ FillNum-1:0] choose_mask;
  logic [ FillIdW-1:0] choose_fb;
  logic                choose_any;
  logic [SetWidth-1:0] choose_set;
  logic [ NumWays-1:0] choose_reserved;
  logic [ NumWays-1:0] choose_busy;
  logic                choose_found;
  logic [WayWidth-1:0] choose_way;
  logic                choose_capacity;
  logic                choose_do;

  assign choose_mask = fb_valid_q & ~fb_error_q & ~fb_chosen_q & ~fb_rows_done_q;
  assign choose_any  = |choose_mask;
  assign choose_fb   = oldest_fill(choose_mask, fb_older_q);
  assign choose_set  = fb_set_q[choose_fb];

  // A choice reaches the mshr table one cycle later, so the ways chosen by the fill
  // buffers are excluded here as well.
  always_comb begin
    choose_reserved = '0;
    for (int m = 0; m < MshrNum; m++) begin
      if (mshr_valid_i[m] && mshr_rsv_valid_i[m] && (line_set(mshr_line_i[m]) == choose_set)) begin
        choose_reserved[mshr_rsv_way_i[m]] = 1'b1;
      end
    end
    for (int f = 0; f < FillNum; f++) begin
      if (fb_valid_q[f] && fb_chosen_q[f] && (fb_set_q[f] == choose_set)) begin
        choose_reserved[fb_way_q[f]] = 1'b1;
      end
    end
  end

  // The set leaves from a flop, loaded from the next state of the fill buffers. The busy
  // ways answer the set of the previous cycle, so while a snoop reads a line nothing
  // acts on them until that set holds.
  logic [SetWidth-1:0] focus_set;
  logic [SetWidth-1:0] focus_d;
  logic [SetWidth-1:0] victim_set_q;
  logic [SetWidth-1:0] busy_set_q;
  logic                busy_fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_set_q <= '0;
      busy_set_q   <= '0;
    end else begin
      victim_set_q <= focus_d;
      busy_set_q   <= victim_set_o;
    end
  end

  assign victim_set_o = victim_set_q;
  assign busy_fresh = busy_set_q == victim_set_o || !victim_busy_any_i;
  assign choose_busy = (victim_set_o == choose_set) ? victim_busy_ways_i : '0;

  // a way whose line has an unacknowledged clean copy is not a victim, because a second
  // write-back entry of the line and a clean acknowledge to a new line must not happen
  function automatic logic [NumWays-1:0] copy_ways(input logic [SetWidth-1:0] set);
    logic [NumWays-1:0] ways;
    ways = '0;
    for (int k = 0; k < WbNum; k++) begin
      if (wb_copy_pending_i[k] && (line_set(wb_line_i[k]) == set)) begin
        ways[wb_copy_way_i[k]] = 1'b1;
      end
    end
    return ways;
  endfunction

  logic [NumWays-1:0] choose_copy;

  assign choose_copy = copy_ways(choose_set);

  adl_miss_victim #(
      .Cfg(Cfg)
  ) u_victim (
      .start_way_i(choose_set[WayWidth-1:0]),
      .state_i    (fill_state_i[choose_fb]),
      .lru_i      (fill_lru_i[choose_fb]),
      .excluded_i (choose_reserved | choose_busy | choose_copy),
      .found_o    (choose_found),
      .way_o      (choose_way),
      .capacity_o (choose_capacity)
  );

  assign choose_do = choose_any && choose_found && !victim_hold_i && busy_fresh;

  logic                rsv_valid_q;
  logic [ MshrIdW-1:0] rsv_id_q;
  logic [WayWidth-1:0] rsv_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_valid_q <= 1'b0;
      rsv_id_q    <= '0;
      rsv_way_q   <= '0;
    end else begin
      rsv_valid_q <= choose_do;
      rsv_id_q    <= fb_mshr_q[choose_fb];
      rsv_way_q   <= choose_way;
    end
  end

  assign rsv_valid_o = rsv_valid_q;
  assign rsv_id_o    = rsv_id_q;
  assign rsv_way_o   = rsv_way_q;

  // data port, registered one cycle ahead, with the snoop data read first on its way
  logic                          port_req_q;
  logic                          port_we_q;
  logic [          WayWidth-1:0] port_way_q;
  logic [DataMacroAddrWidth-1:0] port_row_q;
  logic [           RowBits-1:0] port_wdata_q;
  logic                          port_copy_q;
  logic                          port_capture_q;
  logic [             WbIdW-1:0] port_copy_idx_q;
  logic [           NumWays-1:0] port_ways_q;
  logic                          port_gnt;
  logic                          port_req_d;
  logic                          port_we_d;
  logic [          WayWidth-1:0] port_way_d;
  logic [DataMacroAddrWidth-1:0] port_row_d;
  logic [           RowBits-1:0] port_wdata_d;
  logic                          port_copy_d;

  assign port_gnt = port_req_q && !(snp_data_req_i && (snp_data_way_i == port_way_q));

  assign fill_data_req_o   = port_req_q;
  assign fill_data_we_o    = port_we_q;
  assign fill_data_way_o   = port_way_q;
  assign fill_data_row_o   = port_row_q;
  assign fill_data_wdata_o = port_wdata_q;
  assign fill_resv_ways_o  = port_ways_q;

  // tag engine: read the set, then write the tag once the rows are in
  logic [ FillNum-1:0] tag_mask;
  logic [ FillIdW-1:0] tag_fb;
  logic                tag_any;
  logic                tag_error;
  logic [ MshrIdW-1:0] tag_mshr;
  logic [SetWidth-1:0] tag_set;
  logic [WayWidth-1:0] tag_way;
  logic                install;
  logic                error_drop;
  logic                error_decide;

  assign tag_mask = fb_valid_q & ~fb_installed_q;
  assign tag_any = |tag_mask;
  assign tag_fb = oldest_fill(tag_mask, fb_older_q);
  assign tag_error = fb_error_q[tag_fb];
  assign tag_mshr = fb_mshr_q[tag_fb];
  assign tag_set = fb_set_q[tag_fb];
  assign tag_way = fb_way_q[tag_fb];

  assign fill_tag_rd_req_o = rw_pend_q ? rw_read_q : tag_any && !tag_error && !fb_tag_read_q[tag_fb];
  assign fill_tag_rd_set_o = rw_pend_q ? tw_set_q : tag_set;

  // victim engine: hold the way, judge the line, evict, copy a dirty victim, write the rows
  logic            [      FillNum-1:0]              victim_mask;
  logic            [      FillIdW-1:0]              victim_fb;
  logic                                             victim_any;
  logic                                             victim_ready;
  logic            [     SetWidth-1:0]              victim_set;
  logic            [     WayWidth-1:0]              victim_way;
  logic            [      MshrIdW-1:0]              victim_mshr;
  logic                                             victim_upgrade;
  adl_line_state_t                                  victim_state;
  logic                                             victim_busy;
  logic                                             evict_active;
  logic            [      NumWays-1:0]              victim_others;
  logic            [      NumWays-1:0]              victim_copy;
  logic            [  RowsPerLine-1:0][RowBits-1:0] victim_rows;
  logic            [LineAddrWidth-1:0]              victim_line;
  logic                                             evict_valid;
  logic                                             evict_rechoose;
  logic                                             evict_dirty;
  logic                                             evict_need_tag;
  logic                                             snoop_wait;
  logic                                             tag_ok;
  logic                                             tag_early;
  logic                                             evict_go;
  logic                                             write_ok;
  logic                                             eng_granted;
  logic                                             eng_issue;
  logic                                             eng_we;
  logic            [  RowSelWidth-1:0]              eng_row;
  logic                                             eng_hold;
  logic                                             wants_q;
  logic                                             eng_go;
  logic                                             eng_give_up;
  logic                                             eng_rows_end;
  victim_phase_e                                    phase_d;
  logic            [  RowSelWidth-1:0]              row_d;

  assign victim_mask    = fb_valid_q & ~fb_rows_done_q;
  assign victim_any     = |victim_mask;
  assign victim_fb      = oldest_fill(victim_mask, fb_older_q);
  assign victim_ready   = victim_any && fb_chosen_q[victim_fb];
  assign victim_set     = fb_set_q[victim_fb];
  assign victim_way     = fb_way_q[victim_fb];
  assign victim_mshr    = fb_mshr_q[victim_fb];
  assign victim_upgrade = mshr_upgrade_i[victim_mshr];
  assign victim_state   = fill_state_i[victim_fb][victim_way];
  assign victim_busy    = victim_busy_ways_i[victim_way];
  assign victim_line    = {fill_tag_rd_tags_i[victim_way], victim_set};
  assign victim_rows    = fb_data_q[victim_fb];
  assign focus_set      = victim_any ? victim_set : choose_set;

  always_comb begin
    victim_others = '0;
    for (int m = 0; m < MshrNum; m++) begin
      if (mshr_valid_i[m] && mshr_rsv_valid_i[m] && (MshrIdW'(m) != victim_mshr) && (line_set(
              mshr_line_i[m]
          ) == victim_set)) begin
        victim_others[mshr_rsv_way_i[m]] = 1'b1;
      end
    end
    for (int f = 0; f < FillNum; f++) begin
      if (fb_valid_q[f] && fb_chosen_q[f] && (FillIdW'(f) != victim_fb) &&
          (fb_set_q[f] == victim_set)) begin
        victim_others[fb_way_q[f]] = 1'b1;
      end
    end
  end

  assign victim_copy = copy_ways(victim_set);

  // In the judging cycle the engine reads row 0 only to hold the way. That access keeps
  // drains and load reads of the macro off the way, so until the registered invalidation
  // the judged state changes only by a snoop, an abort or a commit. A load served from
  // the row buffer may still set R in that cycle (see r_lost_q).
  // victim_hold stops the choice and the capacity request, not the eviction of a way
  // chosen before it. The hold is raised from the snoop conflicts of the same cycle,
  // which depend on the drain write an eviction cancels, so waiting here would close
  // a loop. Such a victim holds neither W nor, in adl-base, R, or it is given up here.
  always_comb begin
    evict_active = victim_ready && (phase_q inside {VictimEvict, VictimJudge});
    evict_valid = victim_state.mesi != MesiI;
    evict_rechoose = evict_active && !victim_upgrade &&
                     (victim_others[victim_way] || victim_copy[victim_way] || victim_state.w ||
                      (victim_state.r && !Cfg.SigEnable));
    evict_dirty = !victim_upgrade && (victim_state.mesi == MesiM);
    evict_need_tag = evict_dirty || (!victim_upgrade && evict_valid && victim_state.r);
    write_ok = !victim_busy && busy_fresh;
    // A snoop of the dirty line in S1 would send its SNP_RSP a cycle before the WR_BACK
    // can leave, so the eviction waits for it. A snoop in the invalidation cycle
    // answers a cycle after the WR_BACK can leave.
    // Before the set's tags reach the read port the line is not known, so any snoop in
    // S1 counts as one of the line.
    snoop_wait = evict_dirty && snp_miss_valid_i &&
                 (!fb_tag_read_q[victim_fb] || (snp_miss_line_i == victim_line));
    // The hold of an E or M victim may start in the cycle the set's tags are read. Its
    // judgement and the eviction of an S victim use victim_line, and the read port shows
    // the tags of a read only from the cycle after its grant.
    tag_ok = fb_tag_read_q[victim_fb] ||
             (fill_tag_rd_req_o && fill_tag_rd_gnt_i && !rw_pend_q && tag_fb == victim_fb);
    tag_early = phase_q == VictimEvict && (victim_state.mesi inside {MesiE, MesiM});
    evict_go       = evict_active && !evict_rechoose && !victim_busy && busy_fresh &&
                     (!evict_need_tag || (tag_early ? tag_ok : fb_tag_read_q[victim_fb])) &&
                     !snoop_wait && (!evict_dirty || wb_free_avail_i);
  end

  assign eng_granted = port_gnt && !port_copy_q;

  always_comb begin
    phase_d      = phase_q;
    row_d        = row_q;
    eng_issue    = 1'b0;
    eng_we       = 1'b0;
    eng_row      = row_q;
    eng_hold     = 1'b0;
    eng_go       = 1'b0;
    eng_give_up  = 1'b0;
    eng_rows_end = 1'b0;
    unique case (phase_q)
      VictimEvict: begin
        if (victim_ready) begin
          if (victim_upgrade || (!evict_rechoose && (victim_state.mesi inside {MesiI, MesiS}))) begin
            // An S line cannot turn dirty or take W, so it is invalidated without the
            // judging cycle, and an invalid way needs no invalidation.
            if (victim_upgrade ? write_ok : evict_go) begin
              eng_go    = !victim_upgrade;
              eng_issue = 1'b1;
              eng_we    = 1'b1;
              eng_row   = '0;
              row_d     = '0;
              phase_d   = VictimWrite;
            end
          end else if (evict_rechoose) begin
            eng_give_up = 1'b1;
          end else if (evict_go) begin
            eng_hold  = 1'b1;
            eng_issue = 1'b1;
            eng_row   = '0;
            phase_d   = VictimJudge;
          end
        end
      end
      VictimJudge: begin
        phase_d = VictimEvict;
        if (evict_rechoose) begin
          eng_give_up = 1'b1;
        end else if (evict_go) begin
          eng_go    = 1'b1;
          eng_issue = 1'b1;
          eng_we    = !evict_dirty;
          eng_row   = '0;
          row_d     = '0;
          phase_d   = evict_dirty ? VictimCopy : VictimWrite;
        end else if (evict_need_tag && !fb_tag_read_q[victim_fb] && tag_ok) begin
          // the line turned dirty while its tags are being read: hold one more cycle
          eng_hold  = 1'b1;
          eng_issue = 1'b1;
          eng_row   = '0;
          phase_d   = VictimJudge;
        end
      end
      VictimCopy: begin
        eng_issue = 1'b1;
        if (eng_granted) begin
          if (row_q == RowSelWidth'(RowsPerLine - 1)) begin
            eng_issue = write_ok;
            eng_we    = 1'b1;
            eng_row   = '0;
            row_d     = '0;
            phase_d   = VictimWrite;
          end else begin
            eng_row = row_q + 1'b1;
            row_d   = row_q + 1'b1;
          end
        end
      end
      VictimWrite: begin
        eng_we = 1'b1;
        if (eng_granted) begin
          if (row_q == RowSelWidth'(RowsPerLine - 1)) begin
            eng_rows_end = 1'b1;
            row_d        = '0;
            phase_d      = VictimEvict;
          end else begin
            eng_issue = write_ok;
            eng_row   = row_q + 1'b1;
            row_d     = row_q + 1'b1;
          end
        end else begin
          eng_issue = write_ok;
        end
      end
    endcase
  end

  // Clean-copy reads take the port in cycles the victim engine leaves free. The engine
  // counts the rows it has read of the entry that adl_miss_wb offers, and the entry
  // keeps that offer until its last row is captured.
  logic [      WbIdW-1:0] copy_idx_q;
  logic [RowSelWidth-1:0] copy_row_q;
  logic                   copy_done_q;
  logic                   copy_same;
  logic                   copy_granted;
  logic [RowSelWidth-1:0] copy_row;
  logic                   copy_done;
  logic                   copy_issue;
  logic                   copy_live;

  assign copy_same    = copy_rd_req_i && (copy_rd_idx_i == copy_idx_q);
  assign copy_granted = port_gnt && port_copy_q && (port_copy_idx_q == copy_rd_idx_i);
  assign copy_row     = !copy_same ? '0 : copy_row_q + RowSelWidth'(copy_granted);
  assign copy_done    = copy_same &&
                        (copy_done_q ||
                         (copy_granted && (copy_row_q == RowSelWidth'(RowsPerLine - 1))));
  assign copy_issue   = copy_rd_req_i && !eng_issue && !copy_done;
  assign copy_live    = copy_rd_req_i && (copy_rd_idx_i == port_copy_idx_q);

  always_comb begin
    port_req_d   = eng_issue || copy_issue;
    port_we_d    = eng_issue && eng_we;
    port_way_d   = eng_issue ? victim_way : copy_rd_way_i;
    port_row_d   = eng_issue ? {victim_set, eng_row} : {copy_rd_set_i, copy_row};
    port_wdata_d = victim_rows[eng_row];
    port_copy_d  = !eng_issue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_req_q      <= 1'b0;
      port_we_q       <= 1'b0;
      port_way_q      <= '0;
      port_row_q      <= '0;
      port_copy_q     <= 1'b0;
      port_capture_q  <= 1'b0;
      port_copy_idx_q <= '0;
      port_ways_q     <= '0;
      copy_idx_q      <= '0;
      copy_row_q      <= '0;
      copy_done_q     <= 1'b0;
    end else begin
      port_req_q  <= port_req_d;
      port_we_q   <= port_we_d;
      port_way_q  <= port_way_d;
      port_row_q  <= port_row_d;
      port_copy_q <= port_copy_d;
      // the read that holds the way before the judgement is not kept
      port_capture_q <= port_req_d && !port_we_d && !(eng_issue && eng_hold);
      port_ways_q <= port_req_d ? NumWays'(1) << port_way_d : '0;
      if (copy_issue) begin
        port_copy_idx_q <= copy_rd_idx_i;
      end
      copy_idx_q  <= copy_rd_idx_i;
      copy_row_q  <= copy_row;
      copy_done_q <= copy_done;
    end
  end

  always_ff @(posedge clk_i) begin
    port_wdata_q <= port_wdata_d;
  end


  // eviction, registered from the judging cycle
  logic                     inval_valid_q;
  logic [     SetWidth-1:0] inval_set_q;
  logic [     WayWidth-1:0] inval_way_q;
  logic                     error_inval;
  logic                     evicting_q;
  logic                     alloc_q;
  logic [LineAddrWidth-1:0] alloc_line_q;
  logic                     alloc_clean_q;
  logic                     insert_q;

  assign victim_inval_valid_o = inval_valid_q;
  assign victim_inval_set_o   = inval_set_q;
  assign victim_inval_way_o   = inval_way_q;

  assign sig_insert_valid_o   = insert_q;
  assign sig_insert_line_o    = alloc_line_q;

  // a dirty read-set victim leaves with WR_CLEAN, so the directory keeps this block
  assign wb_alloc_valid_o     = alloc_q;
  assign wb_alloc_line_o      = alloc_line_q;
  assign wb_alloc_clean_o     = alloc_clean_q;
  assign wb_row_valid_o       = capture_q;
  assign wb_row_idx_o         = capture_idx_q;
  assign wb_row_sel_o         = capture_row_q;

  // The last free write-back entry is kept from a clean copy while a victim is judged
  // and while a dirty one is allocated. The flag leaves from a flop set in the cycle
  // before, when whether the victim is dirty is not yet known.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wants_q <= 1'b0;
    end else begin
      wants_q <= eng_hold || (eng_go && evict_dirty);
    end
  end

  assign victim_wants_o = wants_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= VictimEvict;
      row_q         <= '0;
      wb_idx_q      <= '0;
      capture_q     <= 1'b0;
      capture_idx_q <= '0;
      capture_row_q <= '0;
      capacity_q    <= 1'b0;
      inval_valid_q <= 1'b0;
      inval_set_q   <= '0;
      inval_way_q   <= '0;
      error_inval   <= 1'b0;
      evicting_q    <= 1'b0;
      alloc_q       <= 1'b0;
      alloc_line_q  <= '0;
      alloc_clean_q <= 1'b0;
      insert_q      <= 1'b0;
    end else begin
      phase_q <= phase_d;
      row_q   <= row_d;
      if (alloc_q) begin
        wb_idx_q <= wb_alloc_idx_i;
      end
      // a copy read whose entry an abort dropped is not captured
      capture_q <= port_gnt && port_capture_q && (!port_copy_q || copy_live);
      capture_idx_q <= port_copy_q ? port_copy_idx_q : alloc_q ? wb_alloc_idx_i : wb_idx_q;
      capture_row_q <= port_row_q[RowSelWidth-1:0];
      capacity_q <= choose_any && !choose_found && choose_capacity && !victim_hold_i && !tx_abort_i &&
                    busy_fresh;
      inval_valid_q <= (eng_go && evict_valid) || error_decide;
      inval_set_q <= eng_go ? victim_set : tag_set;
      inval_way_q <= eng_go ? victim_way : tag_way;
      error_inval <= error_decide;
      evicting_q <= eng_go;
      alloc_q <= eng_go && evict_dirty;
      if (eng_go) begin
        alloc_line_q  <= victim_line;
        alloc_clean_q <= Cfg.SigEnable && victim_state.r;
      end
      // An insert after the abort edge or the commit's clear would belong to no
      // transaction. In the first commit cycle it would land on the clear and be dropped.
      insert_q <= eng_go && Cfg.SigEnable && evict_valid && victim_state.r && !tx_abort_i &&
                  !victim_hold_i;
    end
  end

  // The tag write leaves from flops and is offered again until it is granted, with its
  // R bit taken afresh each cycle. An upgrade keeps the r bit of the s copy it overwrites.
  // A mark that arrives in the write cycle, from a transactional load that joins then or
  // touched the S copy just before, is not in that R bit. The set is then read again and
  // its row written once more with R set, and COMP_ACK waits for that write.
  logic            tw_req_q;
  logic [WayWidth-1:0] tw_way_q;
  logic [TagWidth-1:0] tw_tag_q;
  adl_mesi_e       tw_state_q;
  logic            tw_r_q;
  logic            tw_r;
  logic            install_ready;
  logic            done_install;
  logic            rw_start;

  assign install_ready = tw_req_q && !rw_pend_q;
  assign done_install  = install_ready && fill_tag_wr_gnt_i;
  assign rw_start     = done_install && !tw_r_q && !tx_abort_i && !victim_hold_i &&
                        (mshr_txld_now_i[tag_mshr] || fill_state_i[tag_fb][tag_way].r);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_req_q   <= 1'b0;
      tw_set_q   <= '0;
      tw_way_q   <= '0;
      tw_tag_q   <= '0;
      tw_state_q <= MesiI;
      tw_r_q     <= 1'b0;
      rw_pend_q  <= 1'b0;
      rw_read_q  <= 1'b0;
      rw_fb_q    <= '0;
    end else begin
      rw_pend_q <= rw_start ||
                   (rw_pend_q && !(!rw_read_q && fill_tag_wr_gnt_i) && !tx_abort_i && !victim_hold_i);
      rw_read_q <= rw_start || (rw_read_q && !fill_tag_rd_gnt_i && !tx_abort_i && !victim_hold_i);
      if (!rw_pend_q) begin
        rw_fb_q    <= tag_fb;
        tw_req_q   <= tw_req_q ? !fill_tag_wr_gnt_i :
                                 tag_any && !tag_error && fb_tag_read_q[tag_fb] && rows_done_d[tag_fb];
        tw_set_q   <= tag_set;
        tw_way_q   <= tag_way;
        tw_tag_q   <= line_tag(mshr_line_i[tag_mshr]);
        tw_state_q <= fb_state_q[tag_fb];
        tw_r_q     <= tw_r;
      end
    end
  end

  // a way left invalid by its victim has R clear
  // R taken in a commit cycle would be written after the clear
  assign tw_r                = !tx_abort_i && !victim_hold_i &&
                               (mshr_txld_now_i[tag_mshr] || fill_state_i[tag_fb][tag_way].r);

  assign fill_tag_wr_req_o   = tw_req_q || (rw_pend_q && !rw_read_q);
  assign fill_tag_wr_set_o   = tw_set_q;
  assign fill_tag_wr_way_o   = tw_way_q;
  assign fill_tag_wr_tag_o   = tw_tag_q;
  assign fill_tag_wr_state_o = tw_state_q;
  assign fill_tag_wr_r_o     = tw_r_q || rw_pend_q;

  // An errored upgrade drops its S copy, because the home node no longer lists this
  // block for the line. It shares the registered invalidate port with the victim engine.
  // The line states arrive late and reach the install report. The buffer and way of the
  // tag engine are decoded from flops, and the states are selected in pairs that are
  // kept, which holds synthesis to a shallow and-or instead of a chain of wide gates.
  localparam int unsigned TagPairs = FillNum * NumWays / 2;

  (* keep *) logic [FillNum-1:0][NumWays-1:0] tag_pick;
  logic      [FillNum*NumWays-1:0]            tag_valid_terms;
  (* keep *) logic [TagPairs-1:0]             tag_valid_pairs;
  logic                                       tag_state_valid;

  always_comb begin
    tag_pick = '0;
    tag_pick[tag_fb][tag_way] = 1'b1;
    for (int f = 0; f < FillNum; f++) begin
      for (int w = 0; w < NumWays; w++) begin
        tag_valid_terms[f*NumWays+w] = tag_pick[f][w] && (fill_state_i[f][w].mesi != MesiI);
      end
    end
    for (int p = 0; p < TagPairs; p++) begin
      tag_valid_pairs[p] = tag_valid_terms[2*p] || tag_valid_terms[2*p+1];
    end
    tag_state_valid = |tag_valid_pairs;
  end

  assign error_drop = tag_any && tag_error && mshr_upgrade_i[tag_mshr] && tag_state_valid;
  assign error_decide = error_drop && !eng_go && !error_inval;

  // An errored fill completes in the cycle its S copy is dropped. The install is split
  // into the part known early and the errored fill that waits on a valid S copy, and
  // both are kept, so the late line state passes a single gate after the and-or.
  (* keep *) logic install_known;
  (* keep *) logic install_unless_valid;

  assign install_known = done_install ||
                         (tag_any && tag_error && (error_inval || !mshr_upgrade_i[tag_mshr]));
  assign install_unless_valid = tag_any && tag_error;
  assign install = install_known || (install_unless_valid && !tag_state_valid);

  // R set on a victim in its judging cycle by a load served from the row buffer leaves
  // with the line. The transaction then aborts with a capacity cause, one cycle later.
  logic r_lost;
  logic r_lost_q;

  always_comb begin
    r_lost = inval_valid_q && !error_inval && !Cfg.SigEnable &&
              fill_state_i[victim_fb][victim_way].r;
    r_lost |= inval_valid_q && !error_inval && Cfg.SigEnable && !insert_q &&
              fill_state_i[victim_fb][victim_way].r;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_lost_q <= 1'b0;
    end else begin
      r_lost_q <= r_lost && !victim_hold_i && !tx_abort_i;
    end
  end

  assign install_valid_o = install;
  assign install_id_o = tag_mshr;


  // completion
  logic [FillNum-1:0] ack_hold;
  logic [FillNum-1:0] ack_mask;
  logic [FillIdW-1:0] ack_fb;
  logic               ack_now;
  logic [FillIdW-1:0] free_fb;
  logic               free_error;

  // the stores waiting on an E grant drain while the mshr still reserves the way, and
  // COMP_ACK waits for them, because the home node may hand the line on at COMP_ACK
  always_comb begin
    for (int f = 0; f < FillNum; f++) begin
      ack_hold[f] = !fb_error_q[f] && (fb_state_q[f] != MesiS) && sb_mshr_wait_i[fb_mshr_q[f]];
    end
  end

  // an older grant released from its hold must not displace a COMP_ACK on offer
  logic               ack_lock_q;
  logic [FillIdW-1:0] ack_lock_fb_q;

  assign ack_mask         = fb_valid_q & fb_installed_q & ~fb_acked_q & ~ack_hold &
                            ~(FillNum'(rw_pend_q) << rw_fb_q);
  assign ack_fb           = ack_lock_q ? ack_lock_fb_q : oldest_fill(ack_mask, fb_older_q);
  assign comp_ack_valid_o = ack_lock_q || |ack_mask;
  assign comp_ack_id_o    = fb_mshr_q[ack_fb];
  assign ack_now          = comp_ack_valid_o && comp_ack_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_lock_q    <= 1'b0;
      ack_lock_fb_q <= '0;
    end else begin
      ack_lock_q    <= comp_ack_valid_o && !comp_ack_ready_i;
      ack_lock_fb_q <= ack_fb;
    end
  end

  // An errored fill completes at its free, which gives way to a good install. The free
  // is worked out for both values of the tag write grant, which arrives late, and the
  // grant picks one at the end.
  logic      [FillNum-1:0]              free_base;
  logic      [FillNum-1:0]              free_mask;
  (* keep *) logic [1:0]                free_valid_by;
  (* keep *) logic [1:0][FillIdW-1:0]   free_fb_by;
  (* keep *) logic [1:0][MshrIdW-1:0]   free_id_by;
  (* keep *) logic [1:0]                free_error_by;

  always_comb begin
    for (int f = 0; f < FillNum; f++) begin
      free_base[f] = fb_valid_q[f] && fb_installed_q[f] &&
                     (fb_acked_q[f] || (ack_now && (ack_fb == FillIdW'(f)))) &&
                     !mshr_waiting_i[fb_mshr_q[f]];
    end
    for (int g = 0; g < 2; g++) begin
      free_mask = free_base & ~(fb_error_q & {FillNum{install_ready && g == 1}});
      free_fb_by[g]    = oldest_fill(free_mask, fb_older_q);
      free_valid_by[g] = |free_mask;
      free_id_by[g]    = fb_mshr_q[free_fb_by[g]];
      free_error_by[g] = free_valid_by[g] && fb_error_q[free_fb_by[g]];
    end
  end

  assign free_fb            = free_fb_by[fill_tag_wr_gnt_i];
  assign free_valid_o       = free_valid_by[fill_tag_wr_gnt_i];
  assign free_id_o          = free_id_by[fill_tag_wr_gnt_i];
  assign fb_free_o          = free_valid_o;
  assign free_error         = free_error_by[fill_tag_wr_gnt_i];

  assign mshr_done_valid_o  = done_install || free_error;
  assign mshr_done_id_o     = done_install ? tag_mshr : free_id_o;
  assign mshr_done_error_o  = !done_install && free_error;
  assign fill_error_event_o = free_error;

  // a fill error that drops a transactional store aborts like a capacity eviction
  logic error_tx_store;

  assign error_tx_store = free_error && mshr_txst_i[free_id_o];

  // So does an errored upgrade that drops a read-set copy, except in the commit cycles,
  // where the commit wins as it does over a capacity eviction.
  logic error_read_set;

  assign error_read_set = error_inval && fill_state_i[tag_fb][tag_way].r && !victim_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_abort_q <= 1'b0;
    end else begin
      error_abort_q <= (error_tx_store || error_read_set) && !tx_abort_i;
    end
  end

  assign capacity_abort_o = capacity_q || error_abort_q || r_lost_q;

  // Drains must not upgrade into a way chosen as a victim and not yet evicted, nor may a
  // clean copy be taken of it. The set compares are kept apart from the way compares,
  // because the ways and the upgrade flag arrive late and synthesis would otherwise put
  // them at the bottom of one deep tree.
  logic [FillNum-1:0] held;
  (* keep *) logic [FillNum-1:0] dr_held_set;
  (* keep *) logic [FillNum-1:0] clean_held_set;

  always_comb begin
    for (int f = 0; f < FillNum; f++) begin
      held[f]           = fb_valid_q[f] && fb_chosen_q[f] && !fb_evicted_q[f];
      dr_held_set[f]    = held[f] && (fb_set_q[f] == line_set(dr_line_i));
      clean_held_set[f] = held[f] && (fb_set_q[f] == line_set(dr_clean_line_i));
    end
  end

  always_comb begin
    dr_block_o   = 1'b0;
    copy_block_o = 1'b0;
    for (int f = 0; f < FillNum; f++) begin
      if (dr_held_set[f] && (fb_way_q[f] == dr_way_i)) begin
        dr_block_o = dr_upgrade_i;
      end
      if (clean_held_set[f] && (fb_way_q[f] == dr_clean_way_i)) begin
        copy_block_o = 1'b1;
      end
    end
  end

  // fill buffer control, with the fields that decide the next victim_set computed ahead
  logic [FillNum-1:0] focus_victims;
  logic [FillNum-1:0] focus_choices;

  always_comb begin
    valid_d     = fb_valid_q;
    error_d     = fb_error_q;
    chosen_d    = fb_chosen_q;
    rows_done_d = fb_rows_done_q;
    set_d       = fb_set_q;
    older_d     = fb_older_q;
    if (choose_do) begin
      chosen_d[choose_fb] = 1'b1;
    end
    if (eng_give_up) begin
      chosen_d[victim_fb] = 1'b0;
    end
    if (eng_rows_end) begin
      rows_done_d[victim_fb] = 1'b1;
    end
    if (free_valid_o) begin
      valid_d[free_fb] = 1'b0;
    end
    if (fill_valid_i) begin
      valid_d[arrive_fb]     = 1'b1;
      error_d[arrive_fb]     = fill_i.error;
      chosen_d[arrive_fb]    = mshr_upgrade_i[arrive_mshr] && !fill_i.error;
      rows_done_d[arrive_fb] = fill_i.error;
      set_d[arrive_fb]       = line_set(mshr_line_i[arrive_mshr]);
      for (int f = 0; f < FillNum; f++) begin
        older_d[f][arrive_fb] = fb_valid_q[f] && (FillIdW'(f) != arrive_fb);
        older_d[arrive_fb][f] = 1'b0;
      end
    end
    focus_victims = valid_d & ~rows_done_d;
    focus_choices = valid_d & ~error_d & ~chosen_d & ~rows_done_d;
    focus_d = |focus_victims ? set_d[oldest_fill(focus_victims, older_d)] :
                               set_d[oldest_fill(focus_choices, older_d)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_valid_q     <= '0;
      fb_mshr_q      <= '0;
      fb_state_q     <= '{default: MesiI};
      fb_error_q     <= '0;
      fb_set_q       <= '0;
      fb_older_q     <= '0;
      fb_chosen_q    <= '0;
      fb_way_q       <= '0;
      fb_evicted_q   <= '0;
      fb_rows_done_q <= '0;
      fb_tag_read_q  <= '0;
      fb_installed_q <= '0;
      fb_acked_q     <= '0;
    end else begin
      fb_valid_q     <= valid_d;
      fb_error_q     <= error_d;
      fb_chosen_q    <= chosen_d;
      fb_rows_done_q <= rows_done_d;
      fb_set_q       <= set_d;
      fb_older_q     <= older_d;
      if (choose_do) begin
        fb_way_q[choose_fb] <= choose_way;
      end
      // the way counts as evicted once its invalidation is out, so drains and clean
      // copies are turned away from it until then
      if (evicting_q) begin
        fb_evicted_q[victim_fb] <= 1'b1;
      end
      if (fill_tag_rd_req_o && fill_tag_rd_gnt_i) begin
        // the read before a second tag write belongs to no buffer
        if (!rw_pend_q) begin
          fb_tag_read_q[tag_fb] <= 1'b1;
        end
      end
      if (install) begin
        fb_installed_q[tag_fb] <= 1'b1;
      end
      if (ack_now) begin
        fb_acked_q[ack_fb] <= 1'b1;
      end
      if (fill_valid_i) begin
        fb_mshr_q[arrive_fb]      <= arrive_mshr;
        fb_state_q[arrive_fb]     <= fill_i.state;
        fb_way_q[arrive_fb]       <= mshr_rsv_way_i[arrive_mshr];
        fb_evicted_q[arrive_fb]   <= mshr_upgrade_i[arrive_mshr];
        fb_tag_read_q[arrive_fb]  <= 1'b0;
        fb_installed_q[arrive_fb] <= 1'b0;
        fb_acked_q[arrive_fb]     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      fb_data_q[arrive_fb] <= fill_i.data;
    end
  end

  assign fb_valid_o = fb_valid_q;
  assign fb_mshr_o  = fb_mshr_q;
  assign fb_error_o = fb_error_q;
  assign fb_data_o  = fb_data_q;

  // The choice, the victim engine and the tag engine each pick their fill
  // buffer late in the cycle, so the state is read for the set of every
  // buffer and selected afterwards.
  assign fill_state_set_o = fb_set_q;

  // assertions
  a_fill_has_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_valid_i || !(&fb_valid_q));

  a_fill_names_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fill_valid_i ||
    (mshr_valid_i[arrive_mshr] && mshr_req_sent_i[arrive_mshr] &&
     (int'(fill_i.id) < int'(MshrNum))));

  a_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fill_valid_i || !(|(fb_valid_q & fb_mshr_match(
      arrive_mshr
  ))));

  a_unique_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fill_valid_i && !fill_i.error && mshr_unique_i[arrive_mshr]) || (fill_i.state == MesiE));

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fill_valid_i && !fill_i.error) || (fill_i.state == MesiS) || (fill_i.state == MesiE));

  a_comp_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !comp_ack_valid_o || (fb_installed_q[ack_fb] && !fb_acked_q[ack_fb]));

  a_error_inval_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !error_decide || (mshr_rsv_valid_i[tag_mshr] && (mshr_rsv_way_i[tag_mshr] == tag_way) &&
                     (fill_state_i[tag_fb][tag_way].mesi == MesiS)));

  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_ack_valid_o && !comp_ack_ready_i |=> comp_ack_valid_o && $stable(
      comp_ack_id_o
  ));

  a_ack_lock_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ack_lock_q || ack_mask[ack_lock_fb_q]);

  a_ack_after_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(comp_ack_valid_o && !fb_error_q[ack_fb] && (fb_state_q[ack_fb] != MesiS)) ||
    !sb_mshr_wait_i[comp_ack_id_o]);

  a_done_good_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(mshr_done_valid_o && !mshr_done_error_o) || (install && !tag_error));

  a_done_error_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(mshr_done_valid_o && mshr_done_error_o) || (free_valid_o && fb_error_q[free_fb]));

  a_free_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !free_valid_o || fb_acked_q[free_fb] || (ack_now && (ack_fb == free_fb)));

  // a row write is decided on the busy ways of the cycle before it
  logic [NumWays-1:0] busy_past_q;
  logic               fresh_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_past_q  <= '0;
      fresh_past_q <= 1'b1;
    end else begin
      busy_past_q  <= victim_busy_ways_i;
      fresh_past_q <= busy_fresh;
    end
  end

  a_no_write_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fill_data_req_o && fill_data_we_o) || (!busy_past_q[fill_data_way_o] && fresh_past_q));

  a_tag_write_after_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tw_req_q || (fb_rows_done_q[tag_fb] && fb_evicted_q[tag_fb]));

  a_rewrite_installed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rw_pend_q || (fb_valid_q[rw_fb_q] && fb_installed_q[rw_fb_q] && !fb_acked_q[rw_fb_q] &&
                   !tw_req_q));

  a_rewrite_read_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rw_read_q || rw_pend_q);

  c_rewrite :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rw_pend_q && fill_tag_wr_gnt_i);

  a_upgrade_way_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(phase_q == VictimEvict && victim_ready && victim_upgrade && eng_issue) ||
    (victim_state.mesi == MesiS) || (victim_state.mesi == MesiI));

  a_victim_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !eng_go ||
    (mshr_rsv_valid_i[victim_mshr] && (mshr_rsv_way_i[victim_mshr] == victim_way)) ||
    (rsv_valid_q && (rsv_id_q == victim_mshr) && (rsv_way_q == victim_way)));

  a_victim_set_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_set_o == focus_set);

  a_resv_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_resv_ways_o == (fill_data_req_o ? NumWays'(1) << fill_data_way_o : '0));

  // the way of an exclusive victim is held from the judging cycle through the invalidation
  logic [NumWays-1:0] resv_past_q;
  logic               judged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_past_q <= '0;
      judged_q    <= 1'b0;
    end else begin
      resv_past_q <= fill_resv_ways_o;
      judged_q    <= eng_go && (phase_q == VictimJudge);
    end
  end

  a_victim_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    victim_inval_valid_o && !error_inval && judged_q |->
    fill_resv_ways_o[victim_inval_way_o] && resv_past_q[victim_inval_way_o] &&
    fill_data_row_o[DataMacroAddrWidth-1:RowSelWidth] == victim_inval_set_o);

  a_engine_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(tag_any && victim_any) || !fb_older_q[victim_fb][tag_fb]);

  // victims, holds and capacity requests
  a_victim_unmarked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(eng_go && evict_valid) ||
    (!victim_state.w && (Cfg.SigEnable || !victim_state.r)));

  a_victim_no_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(eng_go && evict_dirty) || !(snp_miss_valid_i && (snp_miss_line_i == victim_line)));

  a_victim_no_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !eng_go || !victim_copy[victim_way]);

  // buffer whose tags the read port shows, cleared by a second read of an install and
  // by a new fill into that buffer
  logic               read_tags_own_q;
  logic [FillIdW-1:0] read_tags_fb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tags_own_q <= 1'b0;
      read_tags_fb_q  <= '0;
    end else if (fill_tag_rd_req_o && fill_tag_rd_gnt_i) begin
      read_tags_own_q <= !rw_pend_q;
      read_tags_fb_q  <= tag_fb;
    end else if (fill_valid_i && (arrive_fb == read_tags_fb_q)) begin
      read_tags_own_q <= 1'b0;
    end
  end

  // victim_line is used only while the read port shows the tags of the victim's own read
  a_victim_line_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((eng_go && evict_need_tag) ||
      (phase_q == VictimEvict && eng_hold && evict_dirty && snp_miss_valid_i)) ||
    (read_tags_own_q && (read_tags_fb_q == victim_fb)));

  a_hold_no_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(victim_hold_i && choose_do));

  a_hold_no_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capacity_q |-> $past(
      !victim_hold_i && !tx_abort_i
  ));

  a_error_abort_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_abort_q |-> $past(
      error_tx_store || error_read_set
  ));

  a_error_abort_no_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_abort_q && !$past(
      error_tx_store
  ) |-> $past(
      !victim_hold_i && !tx_abort_i
  ));

  a_wr_clean_read_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wb_alloc_valid_o && wb_alloc_clean_o) || Cfg.SigEnable);

  a_copy_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(port_req_q && port_copy_q) || !port_we_q);

  c_capacity_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) capacity_q);

  c_capacity_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    choose_any && !choose_found && choose_capacity && victim_hold_i);

  c_choice_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) choose_any && choose_found && victim_hold_i);

  c_error_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_abort_q);

  c_error_read_set_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_abort_q && $past(error_read_set));

  c_error_read_set_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    error_inval && fill_state_i[tag_fb][tag_way].r && victim_hold_i);

  c_rechoose_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eng_give_up && victim_copy[victim_way]);

  c_read_set_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eng_go && evict_valid && victim_state.r);

  c_judge_give_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == VictimJudge && eng_give_up);

  c_r_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_lost_q);

  c_dirty_read_set_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_alloc_valid_o && wb_alloc_clean_o);

  c_install_r :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_tag_wr_req_o && fill_tag_wr_gnt_i && fill_tag_wr_r_o);

  c_copy_read_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) copy_rd_req_i && eng_issue);

  function automatic logic [FillNum-1:0] fb_mshr_match(input logic [MshrIdW-1:0] id);
    for (int f = 0; f < FillNum; f++) begin
      fb_mshr_match[f] = fb_mshr_q[f] == id;
    end
  endfunction

  // occupancy
  c_fill_both_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &fb_valid_q);

  // fill errors by waiter
  c_fill_error_loads :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i && fill_i.error && mshr_waiting_i[arrive_mshr] && !mshr_store_i[arrive_mshr]);

  c_fill_error_stores :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i && fill_i.error && !mshr_waiting_i[arrive_mshr] && mshr_store_i[arrive_mshr]);

  c_fill_error_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i && fill_i.error && mshr_waiting_i[arrive_mshr] && mshr_store_i[arrive_mshr]);

  c_fill_error_upgrade :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i && fill_i.error && mshr_upgrade_i[arrive_mshr]);

  c_fill_error_drop_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_decide);

  // completion ack
  c_comp_ack_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    |(fb_valid_q & fb_installed_q & ~fb_acked_q & ack_hold));

endmodule
