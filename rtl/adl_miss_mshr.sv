module adl_miss_mshr
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter int unsigned PendEntries = 4,
    localparam int unsigned MshrNum = Cfg.MshrEntries,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbNum = Cfg.WriteBackEntries,
    localparam int unsigned PendIdW = $clog2(PendEntries),
    localparam int unsigned OwnerW = (MshrIdW > PendIdW) ? MshrIdW : PendIdW
) (
    input logic clk_i,
    input logic rst_ni,

    // load misses
    input  logic                     ld_miss_valid_i,
    input  logic [LineAddrWidth-1:0] ld_miss_line_i,
    input  logic                     ld_miss_tx_i,
    output logic                     ld_owner_pend_o,
    output logic [       OwnerW-1:0] ld_owner_idx_o,
    output logic                     pend_room1_o,
    output logic                     pend_room2_o,
    output logic                     relink_valid_o,
    output logic [      PendIdW-1:0] relink_pend_o,
    output logic [      MshrIdW-1:0] relink_mshr_o,

    // drain misses
    input  logic                          dr_miss_valid_i,
    input  adl_drain_miss_t               dr_miss_i,
    input  logic                          dr_block_i,
    output logic                          dr_miss_ready_o,
    output logic            [MshrIdW-1:0] dr_miss_id_o,

    // write-back buffer
    input logic [WbNum-1:0]                    wb_unacked_i,
    input logic [WbNum-1:0][LineAddrWidth-1:0] wb_line_i,
    input logic [WbNum-1:0]                    wb_gone_i,

    // request issue
    input logic               req_sent_valid_i,
    input logic [MshrIdW-1:0] req_sent_id_i,

    // fill engine
    input logic                rsv_valid_i,
    input logic [ MshrIdW-1:0] rsv_id_i,
    input logic [WayWidth-1:0] rsv_way_i,
    input logic                install_valid_i,
    input logic [ MshrIdW-1:0] install_id_i,
    input logic                free_valid_i,
    input logic [ MshrIdW-1:0] free_id_i,

    // snoop match
    input  logic [LineAddrWidth-1:0] snp_miss_line_i,
    output logic                     snp_mshr_hit_o,

    // transactions
    input logic tx_abort_i,
    output logic tx_busy_o,
    output logic [MshrNum-1:0] mshr_txst_o,

    // mshr state
    output logic [MshrNum-1:0]                    mshr_valid_o,
    output logic [MshrNum-1:0][LineAddrWidth-1:0] mshr_line_o,
    output logic [MshrNum-1:0]                    mshr_req_ready_o,
    output logic [MshrNum-1:0]                    mshr_req_sent_o,
    output logic [MshrNum-1:0]                    mshr_unique_o,
    output logic [MshrNum-1:0]                    mshr_upgrade_o,
    output logic [MshrNum-1:0]                    mshr_rsv_valid_o,
    output logic [MshrNum-1:0][     WayWidth-1:0] mshr_rsv_way_o,
    output logic [MshrNum-1:0]                    mshr_store_o,
    output logic [MshrNum-1:0]                    mshr_txld_now_o
);

  localparam int unsigned PendNum = PendEntries;
  localparam int unsigned PrioTimerWidth = 4;

  function automatic logic [MshrIdW-1:0] lowest_mshr(input logic [MshrNum-1:0] vec);
    lowest_mshr = '0;
    for (int i = MshrNum - 1; i >= 0; i--) begin
      if (vec[i]) lowest_mshr = MshrIdW'(i);
    end
  endfunction

  function automatic logic [MshrIdW-1:0] highest_mshr(input logic [MshrNum-1:0] vec);
    highest_mshr = '0;
    for (int i = 0; i < MshrNum; i++) begin
      if (vec[i]) highest_mshr = MshrIdW'(i);
    end
  endfunction

  // load owners name an mshr or a pending line, zero-extended to the wider index
  function automatic logic [OwnerW-1:0] mshr_owner(input logic [MshrIdW-1:0] idx);
    mshr_owner = '0;
    mshr_owner[MshrIdW-1:0] = idx;
  endfunction

  function automatic logic [OwnerW-1:0] pend_owner(input logic [PendIdW-1:0] idx);
    pend_owner = '0;
    pend_owner[PendIdW-1:0] = idx;
  endfunction

  function automatic logic [PendIdW-1:0] lowest_pend(input logic [PendNum-1:0] vec);
    lowest_pend = '0;
    for (int i = PendNum - 1; i >= 0; i--) begin
      if (vec[i]) lowest_pend = PendIdW'(i);
    end
  endfunction

  // mshr table
  logic [       MshrNum-1:0]                    valid_q;
  logic [       MshrNum-1:0][LineAddrWidth-1:0] line_q;
  logic [       MshrNum-1:0]                    req_sent_q;
  logic [       MshrNum-1:0]                    unique_q;
  logic [       MshrNum-1:0]                    upgrade_q;
  logic [       MshrNum-1:0]                    rsv_valid_q;
  logic [       MshrNum-1:0][     WayWidth-1:0] rsv_way_q;
  logic [       MshrNum-1:0]                    store_q;
  logic [       MshrNum-1:0]                    txld_q;
  logic [       MshrNum-1:0]                    txst_q;
  logic [       MshrNum-1:0]                    joinable_q;
  logic [       MshrNum-1:0][        WbNum-1:0] wb_wait_q;

  // lines waiting for an mshr, oldest at the head
  logic [       PendNum-1:0]                    pend_valid_q;
  logic [       PendNum-1:0][LineAddrWidth-1:0] pend_line_q;
  logic [       PendNum-1:0]                    pend_tx_q;
  logic [       PendNum-1:0][        WbNum-1:0] pend_wb_wait_q;
  logic [       PendNum-1:0]                    pend_block_q;
  logic [       PendNum-1:0][      MshrIdW-1:0] pend_block_id_q;
  logic [       PendIdW-1:0]                    pend_head_q;
  logic [       PendIdW-1:0]                    pend_tail_q;
  logic [         PendIdW:0]                    pend_count_q;

  logic                                         drain_prio_q;
  logic [PrioTimerWidth-1:0]                    drain_prio_timer_q;

  // address matches
  logic [       MshrNum-1:0]                    ld_hit_mshr;
  logic [       MshrNum-1:0]                    dr_hit_mshr;
  logic [       MshrNum-1:0]                    snp_hit_mshr;
  logic [       PendNum-1:0]                    ld_hit_pend;
  logic [       PendNum-1:0]                    dr_hit_pend;
  logic [         WbNum-1:0]                    ld_hit_wb;
  logic [         WbNum-1:0]                    dr_hit_wb;
  logic [         WbNum-1:0]                    gone_mask;

  always_comb begin
    for (int m = 0; m < MshrNum; m++) begin
      ld_hit_mshr[m]  = valid_q[m] && (line_q[m] == ld_miss_line_i);
      dr_hit_mshr[m]  = valid_q[m] && (line_q[m] == dr_miss_i.line);
      snp_hit_mshr[m] = valid_q[m] && (line_q[m] == snp_miss_line_i);
    end
    for (int p = 0; p < PendNum; p++) begin
      ld_hit_pend[p] = pend_valid_q[p] && (pend_line_q[p] == ld_miss_line_i);
      dr_hit_pend[p] = pend_valid_q[p] && (pend_line_q[p] == dr_miss_i.line);
    end
    for (int k = 0; k < WbNum; k++) begin
      ld_hit_wb[k] = wb_unacked_i[k] && (wb_line_i[k] == ld_miss_line_i);
      dr_hit_wb[k] = wb_unacked_i[k] && (wb_line_i[k] == dr_miss_i.line);
      gone_mask[k] = wb_gone_i[k];
    end
  end

  assign snp_mshr_hit_o = |snp_hit_mshr;

  // drain side, decided from registered state and the drain alone
  logic [MshrNum-1:0] free_mask;
  logic [MshrIdW-1:0] dr_hit_idx;
  logic [MshrIdW-1:0] dr_pick;
  logic               free_multi;
  logic               dr_join_ok;
  logic               dr_alloc_ok;
  logic               dr_join;
  logic               dr_alloc;
  logic               dr_starved;

  assign free_mask  = ~valid_q;
  assign dr_hit_idx = lowest_mshr(dr_hit_mshr);
  assign dr_pick    = highest_mshr(free_mask);
  assign free_multi = |(free_mask & (free_mask - 1'b1));

  always_comb begin
    dr_join_ok = |dr_hit_mshr && joinable_q[dr_hit_idx];
    // a drain may take the last free mshr only when no load line waits for one
    dr_alloc_ok = !(|dr_hit_mshr) && !(|dr_hit_pend) && |free_mask &&
                  (drain_prio_q || (pend_count_q == '0) || free_multi);
    dr_miss_ready_o = !dr_block_i && (dr_join_ok || dr_alloc_ok);
    dr_miss_id_o = |dr_hit_mshr ? dr_hit_idx : dr_pick;
    dr_join = dr_miss_valid_i && dr_miss_ready_o && |dr_hit_mshr;
    dr_alloc = dr_miss_valid_i && dr_miss_ready_o && !(|dr_hit_mshr);
    dr_starved = dr_miss_valid_i && !dr_block_i && !(|dr_hit_mshr) && !(|dr_hit_pend) &&
                 !dr_alloc_ok;
  end

  // load side
  logic [MshrNum-1:0] avail;
  logic               avail_multi;
  logic               load_alloc_ok;
  logic [MshrIdW-1:0] load_pick;
  logic               head_unblocked;
  logic               head_alloc;
  logic [MshrIdW-1:0] ld_hit_idx;
  logic [PendIdW-1:0] ld_pend_idx;
  logic               ld_join_mshr;
  logic [MshrIdW-1:0] ld_join_idx;
  logic               ld_join_pend;
  logic               ld_alloc;
  logic               ld_enqueue;
  logic               ld_block;
  logic               ld_tx;

  assign avail = free_mask & ~({{(MshrNum - 1) {1'b0}}, dr_alloc} << dr_pick);
  assign avail_multi = |(avail & (avail - 1'b1));
  // keep one mshr back for a drain that was turned away
  assign load_alloc_ok = |avail && (!drain_prio_q || dr_alloc || avail_multi);
  assign load_pick = lowest_mshr(avail);

  assign head_unblocked = !pend_block_q[pend_head_q] ||
                          (free_valid_i && (free_id_i == pend_block_id_q[pend_head_q]));
  assign head_alloc = pend_valid_q[pend_head_q] && head_unblocked && load_alloc_ok;

  assign ld_hit_idx = lowest_mshr(ld_hit_mshr);
  assign ld_pend_idx = lowest_pend(ld_hit_pend);
  assign ld_tx = ld_miss_tx_i && !tx_abort_i;

  always_comb begin
    ld_join_mshr    = 1'b0;
    ld_join_idx     = ld_hit_idx;
    ld_join_pend    = 1'b0;
    ld_alloc        = 1'b0;
    ld_enqueue      = 1'b0;
    ld_block        = 1'b0;
    ld_owner_pend_o = 1'b0;
    ld_owner_idx_o  = mshr_owner(ld_hit_idx);
    if (|ld_hit_mshr && joinable_q[ld_hit_idx]) begin
      ld_join_mshr = ld_miss_valid_i;
    end else if (|ld_hit_pend) begin
      if (head_alloc && (ld_pend_idx == pend_head_q)) begin
        ld_join_mshr   = ld_miss_valid_i;
        ld_join_idx    = load_pick;
        ld_owner_idx_o = mshr_owner(load_pick);
      end else begin
        ld_join_pend    = ld_miss_valid_i;
        ld_owner_pend_o = 1'b1;
        ld_owner_idx_o  = pend_owner(ld_pend_idx);
      end
    end else if (|ld_hit_mshr) begin
      // installed but not yet freed: wait for the next mshr of this line
      ld_enqueue      = ld_miss_valid_i;
      ld_block        = !(free_valid_i && (free_id_i == ld_hit_idx));
      ld_owner_pend_o = 1'b1;
      ld_owner_idx_o  = pend_owner(pend_tail_q);
    end else if (dr_alloc && (dr_miss_i.line == ld_miss_line_i)) begin
      ld_join_mshr   = ld_miss_valid_i;
      ld_join_idx    = dr_pick;
      ld_owner_idx_o = mshr_owner(dr_pick);
    end else if ((pend_count_q == '0) && load_alloc_ok) begin
      ld_alloc       = ld_miss_valid_i;
      ld_owner_idx_o = mshr_owner(load_pick);
    end else begin
      ld_enqueue      = ld_miss_valid_i;
      ld_owner_pend_o = 1'b1;
      ld_owner_idx_o  = pend_owner(pend_tail_q);
    end
  end

  assign relink_valid_o = head_alloc;
  assign relink_pend_o  = pend_head_q;
  assign relink_mshr_o  = load_pick;

  // mshr table update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      line_q      <= '0;
      req_sent_q  <= '0;
      unique_q    <= '0;
      upgrade_q   <= '0;
      rsv_valid_q <= '0;
      rsv_way_q   <= '0;
      store_q     <= '0;
      txld_q      <= '0;
      txst_q      <= '0;
      joinable_q  <= '0;
      wb_wait_q   <= '0;
    end else begin
      for (int m = 0; m < MshrNum; m++) begin
        wb_wait_q[m] <= wb_wait_q[m] & ~gone_mask;
        if (tx_abort_i) begin
          txld_q[m] <= 1'b0;
          txst_q[m] <= 1'b0;
        end
        if (req_sent_valid_i && (req_sent_id_i == MshrIdW'(m))) begin
          req_sent_q[m] <= 1'b1;
        end
        if (rsv_valid_i && (rsv_id_i == MshrIdW'(m))) begin
          rsv_valid_q[m] <= 1'b1;
          rsv_way_q[m]   <= rsv_way_i;
        end
        if (install_valid_i && (install_id_i == MshrIdW'(m))) begin
          joinable_q[m] <= 1'b0;
        end
        if (ld_join_mshr && (ld_join_idx == MshrIdW'(m)) && ld_tx) begin
          txld_q[m] <= 1'b1;
        end
        if (dr_join && (dr_hit_idx == MshrIdW'(m))) begin
          store_q[m] <= 1'b1;
          // the op is fixed once the request leaves, in this cycle too
          if (!req_sent_q[m] && !(req_sent_valid_i && (req_sent_id_i == MshrIdW'(m)))) begin
            unique_q[m] <= 1'b1;
          end
          if (dr_miss_i.tx && !tx_abort_i) begin
            txst_q[m] <= 1'b1;
          end
        end
        if (free_valid_i && (free_id_i == MshrIdW'(m))) begin
          valid_q[m] <= 1'b0;
        end

        if (dr_alloc && (dr_pick == MshrIdW'(m))) begin
          valid_q[m]     <= 1'b1;
          line_q[m]      <= dr_miss_i.line;
          req_sent_q[m]  <= 1'b0;
          unique_q[m]    <= 1'b1;
          upgrade_q[m]   <= dr_miss_i.upgrade;
          rsv_valid_q[m] <= dr_miss_i.upgrade;
          rsv_way_q[m]   <= dr_miss_i.way;
          store_q[m]     <= 1'b1;
          txld_q[m]      <= ld_join_mshr && (ld_join_idx == MshrIdW'(m)) && ld_tx;
          txst_q[m]      <= dr_miss_i.tx && !tx_abort_i;
          joinable_q[m]  <= 1'b1;
          wb_wait_q[m]   <= dr_hit_wb & ~gone_mask;
        end else if ((head_alloc || ld_alloc) && (load_pick == MshrIdW'(m))) begin
          valid_q[m] <= 1'b1;
          line_q[m] <= head_alloc ? pend_line_q[pend_head_q] : ld_miss_line_i;
          req_sent_q[m] <= 1'b0;
          unique_q[m] <= 1'b0;
          upgrade_q[m] <= 1'b0;
          rsv_valid_q[m] <= 1'b0;
          store_q[m] <= 1'b0;
          txld_q[m]      <= (head_alloc && pend_tx_q[pend_head_q] && !tx_abort_i) ||
                            (ld_join_mshr && (ld_join_idx == MshrIdW'(m)) && ld_tx) ||
                            (ld_alloc && ld_tx);
          txst_q[m] <= 1'b0;
          joinable_q[m] <= 1'b1;
          wb_wait_q[m] <= (head_alloc ? pend_wb_wait_q[pend_head_q] : ld_hit_wb) & ~gone_mask;
        end
      end
    end
  end

  // pending line queue update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q    <= '0;
      pend_line_q     <= '0;
      pend_tx_q       <= '0;
      pend_wb_wait_q  <= '0;
      pend_block_q    <= '0;
      pend_block_id_q <= '0;
      pend_head_q     <= '0;
      pend_tail_q     <= '0;
      pend_count_q    <= '0;
    end else begin
      for (int p = 0; p < PendNum; p++) begin
        pend_wb_wait_q[p] <= pend_wb_wait_q[p] & ~gone_mask;
        if (tx_abort_i) begin
          pend_tx_q[p] <= 1'b0;
        end
        if (free_valid_i && (free_id_i == pend_block_id_q[p])) begin
          pend_block_q[p] <= 1'b0;
        end
        if (ld_join_pend && (ld_pend_idx == PendIdW'(p)) && ld_tx) begin
          pend_tx_q[p] <= 1'b1;
        end
      end
      if (head_alloc) begin
        pend_valid_q[pend_head_q] <= 1'b0;
        pend_head_q               <= pend_head_q + 1'b1;
      end
      if (ld_enqueue) begin
        pend_valid_q[pend_tail_q]    <= 1'b1;
        pend_line_q[pend_tail_q]     <= ld_miss_line_i;
        pend_tx_q[pend_tail_q]       <= ld_tx;
        pend_wb_wait_q[pend_tail_q]  <= ld_hit_wb & ~gone_mask;
        pend_block_q[pend_tail_q]    <= ld_block;
        pend_block_id_q[pend_tail_q] <= ld_hit_idx;
        pend_tail_q                  <= pend_tail_q + 1'b1;
      end
      pend_count_q <= pend_count_q + (PendIdW + 1)'(ld_enqueue) - (PendIdW + 1)'(head_alloc);
    end
  end

  assign pend_room1_o = pend_count_q <= (PendIdW + 1)'(PendNum - 1);
  assign pend_room2_o = pend_count_q <= (PendIdW + 1)'(PendNum - 2);

  // drain fairness
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_prio_q       <= 1'b0;
      drain_prio_timer_q <= '0;
    end else if (dr_alloc) begin
      drain_prio_q <= 1'b0;
    end else if (dr_starved) begin
      drain_prio_q       <= 1'b1;
      drain_prio_timer_q <= '0;
    end else if (drain_prio_q) begin
      drain_prio_timer_q <= drain_prio_timer_q + 1'b1;
      if (&drain_prio_timer_q) begin
        drain_prio_q <= 1'b0;
      end
    end
  end

  // outputs
  always_comb begin
    for (int m = 0; m < MshrNum; m++) begin
      mshr_req_ready_o[m] = valid_q[m] && !req_sent_q[m] && (wb_wait_q[m] == '0);
      mshr_txld_now_o[m]  = !tx_abort_i &&
                            (txld_q[m] || (ld_join_mshr && (ld_join_idx == MshrIdW'(m)) && ld_tx));
    end
  end

  assign mshr_valid_o     = valid_q;
  assign mshr_line_o      = line_q;
  assign mshr_req_sent_o  = req_sent_q;
  assign mshr_unique_o    = unique_q;
  assign mshr_upgrade_o   = upgrade_q;
  assign mshr_rsv_valid_o = rsv_valid_q;
  assign mshr_rsv_way_o   = rsv_way_q;
  assign mshr_store_o     = store_q;
  assign tx_busy_o        = |(valid_q & (txld_q | txst_q)) || |(pend_valid_q & pend_tx_q);
  assign mshr_txst_o      = valid_q & txst_q;

  // assertions
  for (genvar i = 0; i < MshrNum; i++) begin : gen_unique
    for (genvar j = i + 1; j < MshrNum; j++) begin : gen_pair
      a_line_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(valid_q[i] && valid_q[j] && (line_q[i] == line_q[j])));
    end
  end

  a_pend_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ld_enqueue || (pend_count_q < (PendIdW + 1)'(PendNum)) || head_alloc);

  a_pend_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_count_q <= (PendIdW + 1)'(PendNum));

  a_pend_joinable_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ld_miss_valid_i || ((ld_hit_pend & (ld_hit_pend - 1'b1)) == '0));

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(head_alloc || ld_alloc) || !valid_q[load_pick]);

  a_drain_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dr_alloc || !valid_q[dr_pick]);

  a_one_load_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(head_alloc && ld_alloc));

  a_alloc_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dr_alloc && (head_alloc || ld_alloc)) || (dr_pick != load_pick));

  a_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_valid_i || valid_q[free_id_i]);

  a_req_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !req_sent_valid_i || mshr_req_ready_o[req_sent_id_i]);

  a_join_before_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !install_valid_i || (valid_q[install_id_i] && joinable_q[install_id_i]));

  // occupancy and write-back order
  c_mshr_all_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &valid_q);

  c_mshr_held_by_wb :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    |(valid_q & ~req_sent_q & ~mshr_req_ready_o));

  // an abort leaves no transactional mark behind
  a_marks_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      tx_abort_i
  ) |-> (txld_q == '0) && (txst_q == '0) && (pend_tx_q == '0));

  c_abort_load_mark :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && |(valid_q & txld_q));

  c_abort_store_mark :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && |(valid_q & txst_q));

  c_abort_pending_mark :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && |(pend_valid_q & pend_tx_q));

endmodule
