module adl_pipe_dqueue
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    localparam int unsigned Entries = Cfg.StoreBufferEntries,
    localparam int unsigned EntryIdWidth = $clog2(Cfg.StoreBufferEntries),
    localparam int unsigned RowAddrWidth = DwAddrWidth - 1,
    localparam int unsigned Slots = 4,
    localparam int unsigned RoomWidth = $clog2(Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // d1 hits
    input  logic                    enq_valid_i,
    input  logic [EntryIdWidth-1:0] enq_entry_i,
    input  logic [RowAddrWidth-1:0] enq_row_i,
    input  logic [    WayWidth-1:0] enq_way_i,
    input  logic                    enq_tx_i,
    input  logic [    RowBytes-1:0] enq_mask_i,
    input  logic [     RowBits-1:0] enq_data_i,
    output logic [   RoomWidth-1:0] room_o,

    // way owners of this cycle
    input  logic [NumWays-1:0] snp_resv_ways_i,
    input  logic [NumWays-1:0] fill_resv_ways_i,
    input  logic               ld_req_i,
    input  logic [WayWidth-1:0] ld_way_i,
    input  logic               ld_urgent_i,
    input  logic               pressure_i,
    output logic               ld_gnt_o,

    // row reads and writes
    output logic [1:0]                              rd_req_o,
    output logic [1:0][          WayWidth-1:0]      rd_way_o,
    output logic [1:0][DataMacroAddrWidth-1:0]      rd_row_o,
    output logic [1:0]                              rd_urgent_o,
    input  logic [1:0][           RowBits-1:0]      rd_rdata_i,
    output logic [1:0]                              wr_req_o,
    output logic [1:0][          WayWidth-1:0]      wr_way_o,
    output logic [1:0][DataMacroAddrWidth-1:0]      wr_row_o,
    output logic [1:0][           RowBits-1:0]      wr_data_o,
    output logic [1:0]                              wr_urgent_o,

    // write reports
    output logic [1:0]                write_valid_o,
    output logic [1:0][SetWidth-1:0]  write_set_o,
    output logic [1:0][WayWidth-1:0]  write_way_o,
    output logic [1:0]                write_tx_o,

    // store-buffer entries
    output logic [Entries-1:0] free_o,
    output logic [Entries-1:0] retry_o,
    output logic [Entries-1:0] queued_o,

    // line events
    input logic                snp_s2_valid_i,
    input logic [SetWidth-1:0] snp_s2_set_i,
    input logic [WayWidth-1:0] snp_s2_way_i,
    input logic                victim_inval_valid_i,
    input logic [SetWidth-1:0] victim_inval_set_i,
    input logic [WayWidth-1:0] victim_inval_way_i,
    input logic                fill_inst_valid_i,
    input logic [SetWidth-1:0] fill_inst_set_i,
    input logic [WayWidth-1:0] fill_inst_way_i,
    input logic                tx_abort_i,

    // snoop match
    output logic [Slots-1:0]                    slot_valid_o,
    output logic [Slots-1:0][LineAddrWidth-1:0] slot_line_o,
    output logic [Slots-1:0]                    slot_tx_o,

    output logic busy_o
);

  localparam int unsigned SlotIdWidth = $clog2(Slots);
  localparam int unsigned LostWidth = 3;
  localparam logic [LostWidth-1:0] UrgentAfter = LostWidth'(4);

  typedef logic [RowBytes-1:0][7:0] row_bytes_t;

  logic       [Slots-1:0]                   valid_q;
  logic       [Slots-1:0][EntryIdWidth-1:0] entry_q;
  logic       [Slots-1:0][RowAddrWidth-1:0] row_q;
  logic       [Slots-1:0][    WayWidth-1:0] way_q;
  logic       [Slots-1:0]                   tx_q;
  logic       [Slots-1:0][    RowBytes-1:0] mask_q;
  row_bytes_t [Slots-1:0]                   data_q;
  logic       [Slots-1:0]                   read_done_q;
  logic       [Slots-1:0]                   read_back_q;
  logic       [Slots-1:0]                   read_port_q;
  logic       [Slots-1:0][   LostWidth-1:0] lost_q;
  logic       [Slots-1:0][       Slots-1:0] older_q;

  // slot fields
  logic [Slots-1:0][SetWidth-1:0] set;
  logic [Slots-1:0][NumWays-1:0] way_hot;
  logic [Slots-1:0] urgent;
  logic [Slots-1:0] event_hit;
  logic [Slots-1:0] row_blocked;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      set[s] = row_q[s][RowSelWidth+:SetWidth];
      way_hot[s] = NumWays'(1) << way_q[s];
      urgent[s] = lost_q[s] == UrgentAfter;
      event_hit[s] =
          (snp_s2_valid_i && snp_s2_set_i == set[s] && snp_s2_way_i == way_q[s]) ||
          (victim_inval_valid_i && victim_inval_set_i == set[s] &&
           victim_inval_way_i == way_q[s]) ||
          (fill_inst_valid_i && fill_inst_set_i == set[s] && fill_inst_way_i == way_q[s]);
      row_blocked[s] = 1'b0;
      for (int t = 0; t < Slots; t++) begin
        if (valid_q[t] && older_q[t][s] && row_q[t] == row_q[s]) begin
          row_blocked[s] = 1'b1;
        end
      end
    end
  end

  // ready slots
  logic [NumWays-1:0] resv_ways;
  logic [Slots-1:0] need_read;
  logic [Slots-1:0] rd_ready;
  logic [Slots-1:0] wr_ready;

  assign resv_ways = snp_resv_ways_i | fill_resv_ways_i;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      need_read[s] = !(&mask_q[s]) && !read_done_q[s] && !read_back_q[s];
      rd_ready[s] = valid_q[s] && need_read[s] && !row_blocked[s];
      wr_ready[s] = valid_q[s] && !need_read[s] && !row_blocked[s] && !event_hit[s];
    end
  end

  // Candidates come from flops and the reservations only. Writes are taken
  // first, oldest first, then reads on the ways still unused. The second pick
  // of each kind is taken from the candidates directly rather than after the
  // first, because the line events arrive late and the read way goes on to
  // the data macro addresses. The abort is applied after the choice, because
  // it cancels every slot anyway.
  function automatic logic [Slots-1:0] oldest(input logic [Slots-1:0] candidates,
                                              input logic [Slots-1:0] valid,
                                              input logic [Slots-1:0][Slots-1:0] older);
    for (int s = 0; s < Slots; s++) begin
      oldest[s] = candidates[s];
      for (int t = 0; t < Slots; t++) begin
        if (candidates[t] && valid[t] && older[t][s]) begin
          oldest[s] = 1'b0;
        end
      end
    end
  endfunction

  // the older candidates all share one way, and the slot is on another
  function automatic logic [Slots-1:0] next_oldest(input logic [Slots-1:0] candidates,
                                                   input logic [Slots-1:0] valid,
                                                   input logic [Slots-1:0][Slots-1:0] older,
                                                   input logic [Slots-1:0][Slots-1:0] one_way);
    for (int s = 0; s < Slots; s++) begin
      logic ahead;
      logic clash;
      ahead = 1'b0;
      clash = 1'b0;
      for (int t = 0; t < Slots; t++) begin
        if (candidates[t] && valid[t] && older[t][s]) begin
          ahead = 1'b1;
          if (one_way[t][s]) begin
            clash = 1'b1;
          end
          for (int u = 0; u < Slots; u++) begin
            if (candidates[u] && valid[u] && older[u][s] && !one_way[t][u]) begin
              clash = 1'b1;
            end
          end
        end
      end
      next_oldest[s] = candidates[s] && ahead && !clash;
    end
  endfunction

  function automatic logic [NumWays-1:0] ways_of(input logic [Slots-1:0] picked,
                                                 input logic [Slots-1:0][NumWays-1:0] hot);
    ways_of = '0;
    for (int s = 0; s < Slots; s++) begin
      if (picked[s]) begin
        ways_of = ways_of | hot[s];
      end
    end
  endfunction

  function automatic logic [Slots-1:0] off_ways(input logic [Slots-1:0] candidates,
                                                input logic [NumWays-1:0] ways,
                                                input logic [Slots-1:0][NumWays-1:0] hot);
    for (int s = 0; s < Slots; s++) begin
      off_ways[s] = candidates[s] && !(|(hot[s] & ways));
    end
  endfunction

  logic [Slots-1:0][Slots-1:0] same_way;
  logic [1:0][Slots-1:0] wr_pick;
  logic [1:0][Slots-1:0] rd_pick;
  logic [Slots-1:0] wr_open;
  logic [Slots-1:0] wr_first;
  logic [Slots-1:0] wr_last;
  logic [Slots-1:0] rd_open;
  logic [Slots-1:0] rd_first;
  logic [Slots-1:0] rd_last;
  logic [NumWays-1:0] write_ways;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      for (int t = 0; t < Slots; t++) begin
        same_way[s][t] = way_q[s] == way_q[t];
      end
    end
  end

  assign wr_open = off_ways(wr_ready, resv_ways, way_hot);
  assign wr_first = oldest(wr_open, valid_q, older_q);
  assign wr_last = next_oldest(wr_open, valid_q, older_q, same_way);
  assign write_ways = ways_of(wr_first | wr_last, way_hot);
  assign rd_open = off_ways(rd_ready, resv_ways | write_ways, way_hot);
  assign rd_first = oldest(rd_open, valid_q, older_q);
  assign rd_last = next_oldest(rd_open, valid_q, older_q, same_way);
  assign wr_pick = {wr_last, wr_first};
  assign rd_pick = {rd_last, rd_first};

  // candidate ports
  logic [1:0][SlotIdWidth-1:0] wr_slot;
  logic [1:0][SlotIdWidth-1:0] rd_slot;
  row_bytes_t [Slots-1:0] merged;

  function automatic logic [SlotIdWidth-1:0] slot_index(input logic [Slots-1:0] onehot);
    slot_index = '0;
    for (int s = 0; s < Slots; s++) begin
      if (onehot[s]) begin
        slot_index = slot_index | SlotIdWidth'(s);
      end
    end
  endfunction

  // the row read in the previous cycle goes under the store bytes
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      for (int b = 0; b < RowBytes; b++) begin
        merged[s][b] = (read_back_q[s] && !mask_q[s][b]) ?
            rd_rdata_i[read_port_q[s]][b*8+:8] : data_q[s][b];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      wr_slot[p] = slot_index(wr_pick[p]);
      rd_slot[p] = slot_index(rd_pick[p]);
      wr_req_o[p] = |wr_pick[p] && !tx_abort_i;
      wr_way_o[p] = way_q[wr_slot[p]];
      wr_row_o[p] = row_q[wr_slot[p]][DataMacroAddrWidth-1:0];
      wr_data_o[p] = merged[wr_slot[p]];
      wr_urgent_o[p] = urgent[wr_slot[p]];
      rd_req_o[p] = |rd_pick[p] && !tx_abort_i;
      rd_way_o[p] = way_q[rd_slot[p]];
      rd_row_o[p] = row_q[rd_slot[p]][DataMacroAddrWidth-1:0];
      rd_urgent_o[p] = urgent[rd_slot[p]];
    end
  end

  // The load's way arrives late and only masks the candidates. A candidate
  // ahead of the load wins its way unless the load has replayed twice.
  logic [NumWays-1:0] ld_way_hot;
  logic [NumWays-1:0] ahead_ways;
  logic [1:0] wr_gnt;
  logic [1:0] rd_gnt;
  logic [NumWays-1:0] ld_held;

  assign ld_way_hot = ld_req_i ? NumWays'(1) << ld_way_i : '0;

  always_comb begin
    ahead_ways = '0;
    for (int p = 0; p < 2; p++) begin
      if (wr_req_o[p] && (wr_urgent_o[p] || pressure_i)) begin
        ahead_ways = ahead_ways | (NumWays'(1) << wr_way_o[p]);
      end
      if (rd_req_o[p] && (rd_urgent_o[p] || pressure_i)) begin
        ahead_ways = ahead_ways | (NumWays'(1) << rd_way_o[p]);
      end
    end
    for (int p = 0; p < 2; p++) begin
      wr_gnt[p] = wr_req_o[p] && !(ld_req_i && ld_way_i == wr_way_o[p] &&
                                   (ld_urgent_i || !(wr_urgent_o[p] || pressure_i)));
      rd_gnt[p] = rd_req_o[p] && !(ld_req_i && ld_way_i == rd_way_o[p] &&
                                   (ld_urgent_i || !(rd_urgent_o[p] || pressure_i)));
    end
  end

  assign ld_gnt_o = ld_req_i && !(|(ld_way_hot & resv_ways)) &&
                    (ld_urgent_i || !(|(ld_way_hot & ahead_ways)));
  assign ld_held = ld_gnt_o ? ld_way_hot : '0;

  // per-slot results
  logic [Slots-1:0] wr_granted;
  logic [Slots-1:0] rd_granted;
  logic [Slots-1:0] rd_granted_port;
  logic [Slots-1:0] lost;
  logic [Slots-1:0] cancel;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      wr_granted[s] = (wr_pick[0][s] && wr_gnt[0]) || (wr_pick[1][s] && wr_gnt[1]);
      rd_granted[s] = (rd_pick[0][s] && rd_gnt[0]) || (rd_pick[1][s] && rd_gnt[1]);
      rd_granted_port[s] = rd_pick[1][s];
      lost[s] = (rd_ready[s] || wr_ready[s]) && !wr_granted[s] && !rd_granted[s] &&
          (|(way_hot[s] & (resv_ways | ld_held)));
      cancel[s] = valid_q[s] && (tx_abort_i || event_hit[s]);
    end
  end

  // write reports
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      write_valid_o[p] = wr_gnt[p];
      write_set_o[p] = set[wr_slot[p]];
      write_way_o[p] = way_q[wr_slot[p]];
      write_tx_o[p] = tx_q[wr_slot[p]];
    end
  end

  // store-buffer entries
  always_comb begin
    free_o   = '0;
    retry_o  = '0;
    queued_o = '0;
    for (int s = 0; s < Slots; s++) begin
      if (wr_granted[s]) begin
        free_o[entry_q[s]] = 1'b1;
      end
      if (cancel[s]) begin
        retry_o[entry_q[s]] = 1'b1;
      end
      if (valid_q[s]) begin
        queued_o[entry_q[s]] = 1'b1;
      end
    end
  end

  // lowest free slot
  logic [Slots-1:0] alloc;
  logic [RoomWidth-1:0] room;

  always_comb begin
    alloc = '0;
    room  = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!valid_q[s]) begin
        alloc = '0;
        alloc[s] = enq_valid_i;
      end
    end
    for (int s = 0; s < Slots; s++) begin
      room = room + RoomWidth'(!valid_q[s]);
    end
  end

  assign room_o = room;

  // snoop match
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_valid_o[s] = valid_q[s];
      slot_line_o[s]  = row_q[s][RowAddrWidth-1:RowSelWidth];
      slot_tx_o[s]    = valid_q[s] & tx_q[s];
    end
  end

  assign busy_o = |valid_q;

  // slot registers
  logic [Slots-1:0] leave;

  assign leave = wr_granted | cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      entry_q <= '0;
      row_q <= '0;
      way_q <= '0;
      tx_q <= '0;
      mask_q <= '0;
      read_done_q <= '0;
      read_back_q <= '0;
      read_port_q <= '0;
      lost_q <= '0;
      older_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (alloc[s]) begin
          valid_q[s] <= 1'b1;
          entry_q[s] <= enq_entry_i;
          row_q[s] <= enq_row_i;
          way_q[s] <= enq_way_i;
          tx_q[s] <= enq_tx_i;
          mask_q[s] <= enq_mask_i;
          read_done_q[s] <= 1'b0;
          read_back_q[s] <= 1'b0;
          lost_q[s] <= '0;
        end else if (leave[s]) begin
          valid_q[s] <= 1'b0;
          read_back_q[s] <= 1'b0;
        end else if (valid_q[s]) begin
          if (read_back_q[s]) begin
            read_done_q[s] <= 1'b1;
          end
          read_back_q[s] <= rd_granted[s];
          if (rd_granted[s]) begin
            read_port_q[s] <= rd_granted_port[s];
          end
          if (lost[s] && lost_q[s] != UrgentAfter) begin
            lost_q[s] <= lost_q[s] + LostWidth'(1);
          end
        end
        for (int t = 0; t < Slots; t++) begin
          if (alloc[t]) begin
            older_q[s][t] <= valid_q[s] && !leave[s];
          end else if (alloc[s]) begin
            older_q[s][t] <= 1'b0;
          end
        end
      end
    end
  end

  // row data has no reset, the slot state qualifies it
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (alloc[s]) begin
        data_q[s] <= enq_data_i;
      end else if (read_back_q[s]) begin
        data_q[s] <= merged[s];
      end
    end
  end

  // assertions
  logic [Slots-1:0] entry_clash;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      entry_clash[s] = 1'b0;
      for (int t = 0; t < Slots; t++) begin
        if (s != t && valid_q[s] && valid_q[t] && entry_q[s] == entry_q[t]) begin
          entry_clash[s] = 1'b1;
        end
      end
    end
  end

  a_enq_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |-> room_o != '0)
  else $error("drain entered a full queue");

  a_entries_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_clash == '0)
  else $error("one store-buffer entry in two slots");

  a_picks_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0(wr_pick[0]) && $onehot0(wr_pick[1]) && $onehot0(rd_pick[0]) &&
                   $onehot0(rd_pick[1]))
  else $error("two slots on one port");

  a_ways_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!wr_req_o[1] || wr_way_o[1] != wr_way_o[0]) &&
                   (!rd_req_o[1] || rd_way_o[1] != rd_way_o[0]) &&
                   (!rd_req_o[0] || !wr_req_o[0] || rd_way_o[0] != wr_way_o[0]) &&
                   (!rd_req_o[0] || !wr_req_o[1] || rd_way_o[0] != wr_way_o[1]) &&
                   (!rd_req_o[1] || !wr_req_o[0] || rd_way_o[1] != wr_way_o[0]) &&
                   (!rd_req_o[1] || !wr_req_o[1] || rd_way_o[1] != wr_way_o[1]))
  else $error("two drain candidates on one way");

  a_ports_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!wr_req_o[1] || wr_req_o[0]) && (!rd_req_o[1] || rd_req_o[0]))
  else $error("second port used without the first");

  a_no_issue_on_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_abort_i |-> rd_req_o == '0 && wr_req_o == '0)
  else $error("drain issued in the abort cycle");

  a_abort_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i |=> valid_q == '0)
  else $error("queue not empty after the abort");

  a_not_written_and_cancelled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_granted & cancel) == '0)
  else $error("queued drain written and cancelled in one cycle");

  a_candidates_off_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!wr_req_o[0] || !resv_ways[wr_way_o[0]]) &&
                   (!wr_req_o[1] || !resv_ways[wr_way_o[1]]) &&
                   (!rd_req_o[0] || !resv_ways[rd_way_o[0]]) &&
                   (!rd_req_o[1] || !resv_ways[rd_way_o[1]]))
  else $error("drain candidate on a reserved way");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rd_req_o, wr_req_o, rd_urgent_o, wr_urgent_o, ld_gnt_o, room_o, busy_o}
  ))
  else $error("queue outputs unknown");

  // covers
  c_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &valid_q);

  c_two_reads_two_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &rd_gnt && &wr_gnt);

  c_write_after_read_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(wr_granted & read_back_q));

  c_urgent_over_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ld_req_i && !ld_gnt_o && !ld_urgent_i && !pressure_i && !(|(ld_way_hot & resv_ways)));

  c_load_masks_candidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(rd_req_o & ~rd_gnt) || |(wr_req_o & ~wr_gnt));

  c_row_order_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(valid_q & row_blocked));

  c_cancel_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(valid_q & event_hit) && !tx_abort_i);

  c_abort_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && &valid_q);

endmodule
