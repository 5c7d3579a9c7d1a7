module adl_pipe_drain
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    localparam int unsigned Entries = Cfg.StoreBufferEntries,
    localparam int unsigned EntryIdWidth = $clog2(Cfg.StoreBufferEntries),
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned RowAddrWidth = DwAddrWidth - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // entry pick
    output logic                    pick_ready_o,
    input  logic                    pick_valid_i,
    input  logic [EntryIdWidth-1:0] pick_entry_i,

    // entry contents
    input logic [Entries-1:0][RowAddrWidth-1:0] entry_row_i,
    input logic [Entries-1:0][    RowBytes-1:0] entry_mask_i,
    input logic [Entries-1:0][     RowBits-1:0] entry_data_i,
    input logic [Entries-1:0]                   entry_tx_i,
    input logic                                 occupied_high_i,

    // results back to the entries
    output logic                    d1_release_o,
    output logic [EntryIdWidth-1:0] d1_release_entry_o,
    output logic                    d1_release_wait_o,
    output logic [     MshrIdW-1:0] d1_release_mshr_o,
    output logic                    d1_release_rest_o,
    output logic                    d2_release_o,
    output logic [EntryIdWidth-1:0] d2_release_entry_o,
    output logic                    d2_release_done_o,

    // tag state
    input adl_line_state_t [NumSets-1:0][NumWays-1:0] line_state_i,

    // tag copy 1
    output logic                     dr_tag_req_o,
    output logic [     SetWidth-1:0] dr_tag_set_o,
    input  logic                     dr_tag_gnt_i,
    output logic [LineAddrWidth-1:0] dr_tag_line_o,
    input  logic [      NumWays-1:0] dr_tag_hit_way_i,
    output logic                     dr_write_valid_o,
    output logic [     SetWidth-1:0] dr_write_set_o,
    output logic [     WayWidth-1:0] dr_write_way_o,
    output logic                     dr_write_tx_o,

    // data array
    output logic                          dr_data_rd_req_o,
    output logic [          WayWidth-1:0] dr_data_rd_way_o,
    output logic [DataMacroAddrWidth-1:0] dr_data_rd_row_o,
    output logic                          dr_data_urgent_o,
    output logic                          dr_data_pressure_o,
    input  logic                          dr_data_rd_gnt_i,
    input  logic [           RowBits-1:0] dr_data_rdata_i,
    output logic                          dr_data_wr_req_o,
    output logic [          WayWidth-1:0] dr_data_wr_way_o,
    output logic [DataMacroAddrWidth-1:0] dr_data_wr_row_o,
    output logic [           RowBits-1:0] dr_data_wdata_o,
    input  logic                          dr_data_wr_gnt_i,

    // miss unit
    output logic                          dr_miss_valid_o,
    output adl_drain_miss_t               dr_miss_o,
    input  logic                          dr_miss_ready_i,
    input  logic            [MshrIdW-1:0] dr_miss_id_i,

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
    output logic                     dr_d2_valid_o,
    output logic [LineAddrWidth-1:0] dr_d2_line_o,
    output logic                     dr_d2_tx_o,
    input  logic                     snp_s2_valid_i,
    input  logic [     SetWidth-1:0] snp_s2_set_i,
    input  logic [     WayWidth-1:0] snp_s2_way_i,

    // victim invalidate
    input logic                victim_inval_valid_i,
    input logic [SetWidth-1:0] victim_inval_set_i,
    input logic [WayWidth-1:0] victim_inval_way_i,

    // load read of this cycle and entries held for waiting loads
    input logic                    ld_data_req_i,
    input logic [  WayWidth-1:0]   ld_data_way_i,
    input logic [   Entries-1:0]   drain_block_i,

    input  logic tx_abort_i,
    output logic busy_o
);

  localparam int unsigned Slots = 4;
  localparam int unsigned SlotIdWidth = $clog2(Slots);
  localparam int unsigned LostWidth = 2;
  localparam logic [LostWidth-1:0] LostLimit = LostWidth'(2);

  typedef logic [RowBytes-1:0][7:0] row_bytes_t;

  function automatic logic [WayWidth-1:0] way_index(input logic [NumWays-1:0] onehot);
    way_index = '0;
    for (int w = 0; w < NumWays; w++) begin
      if (onehot[w]) begin
        way_index = way_index | WayWidth'(w);
      end
    end
  endfunction

  function automatic logic [SlotIdWidth-1:0] slot_index(input logic [Slots-1:0] onehot);
    slot_index = '0;
    for (int s = 0; s < Slots; s++) begin
      if (onehot[s]) begin
        slot_index = slot_index | SlotIdWidth'(s);
      end
    end
  endfunction

  logic d0_valid_q;
  logic [EntryIdWidth-1:0] d0_entry_q;
  logic d1_valid_q;
  logic d1_first_q;
  logic [EntryIdWidth-1:0] d1_entry_q;
  logic [NumWays-1:0] d1_way_q;

  // drain queue
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0] slot_dead_q;
  logic [Slots-1:0] slot_write_q;
  logic [Slots-1:0] slot_first_q;
  logic [Slots-1:0][EntryIdWidth-1:0] slot_entry_q;
  logic [Slots-1:0][WayWidth-1:0] slot_way_q;
  logic [Slots-1:0][LostWidth-1:0] slot_lost_q;
  logic [Slots-1:0][Slots-1:0] slot_older_q;
  row_bytes_t [Slots-1:0] slot_data_q;

  logic d1_free;
  logic [Slots-1:0] slot_free;
  logic [Slots-1:0] slot_alloc;

  // d0: tag copy 1 read
  logic d0_advance;

  // copy 1 is read only when d1 frees, so the compare in the next cycle is this entry's
  assign dr_tag_req_o = d0_valid_q & ~tx_abort_i & d1_free;
  assign dr_tag_set_o = entry_row_i[d0_entry_q][RowSelWidth+:SetWidth];
  assign d0_advance   = dr_tag_req_o & dr_tag_gnt_i & d1_free;
  assign pick_ready_o = ~tx_abort_i & (~d0_valid_q | d0_advance);

  // d1: compare, then queue or miss
  logic [LineAddrWidth-1:0] d1_line;
  logic [SetWidth-1:0] d1_set;
  logic [NumWays-1:0] d1_way_hot;
  logic [WayWidth-1:0] d1_way;
  logic [NumWays-1:0] d1_set_owned;
  logic [NumWays-1:0] d1_set_shared;
  logic [NumWays-1:0] d1_set_dirty;
  logic [NumWays-1:0] d1_kill_hot;
  logic [Slots-1:0] d1_line_queued;
  logic d1_tx;
  logic d1_owned;
  logic d1_dirty;
  logic d1_kill;
  logic d1_busy;
  logic d1_clean;
  logic d1_clean_wait;
  logic d1_full;
  logic d1_go;
  logic d1_needs_miss;
  logic d1_cancel;
  logic d1_to_queue;

  assign d1_line = entry_row_i[d1_entry_q][RowAddrWidth-1:RowSelWidth];
  assign d1_set = line_set(d1_line);
  assign d1_way_hot = d1_first_q ? dr_tag_hit_way_i : d1_way_q;
  assign d1_way = way_index(d1_way_hot);

  // the state and kill vectors of the set come from flops, so the late hit way only
  // passes an and-or
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      d1_set_owned[w] = line_state_i[d1_set][w].mesi inside {MesiE, MesiM};
      d1_set_shared[w] = line_state_i[d1_set][w].mesi == MesiS;
      d1_set_dirty[w] = line_state_i[d1_set][w].mesi == MesiM && !line_state_i[d1_set][w].w;
      d1_kill_hot[w] =
          (snp_s2_valid_i && snp_s2_set_i == d1_set && snp_s2_way_i == WayWidth'(w)) ||
          (victim_inval_valid_i && victim_inval_set_i == d1_set &&
           victim_inval_way_i == WayWidth'(w));
    end
    for (int s = 0; s < Slots; s++) begin
      d1_line_queued[s] = slot_valid_q[s] &&
          entry_row_i[slot_entry_q[s]][RowAddrWidth-1:RowSelWidth] == d1_line;
    end
  end

  assign d1_tx = entry_tx_i[d1_entry_q];
  assign d1_owned = |(d1_way_hot & d1_set_owned);
  assign d1_dirty = |(d1_way_hot & d1_set_dirty);
  assign d1_kill = tx_abort_i || (|(d1_way_hot & d1_kill_hot));
  assign d1_busy = dr_clean_busy_i;
  assign d1_full = &entry_mask_i[d1_entry_q];

  // A transactional store never writes a dirty line whose W is clear. It asks
  // for a clean copy and comes back after the WB_ACK has made the line E, so the
  // home node keeps the value from before the transaction. A queued drain of the
  // same line would write during the copy, so the request waits until none is left.
  assign d1_clean_wait = d1_valid_q && d1_tx && d1_owned && d1_dirty && !d1_kill && !d1_busy &&
      (|d1_line_queued);
  assign d1_clean = d1_valid_q && d1_tx && d1_owned && d1_dirty && !d1_kill && !d1_busy &&
      !(|d1_line_queued);

  // a retried d1 only rereads the state flops of its way, so anything but E or M cancels it
  assign d1_needs_miss = d1_valid_q && d1_first_q && !d1_owned && !d1_kill && !d1_busy;
  assign d1_cancel = d1_valid_q &&
      (d1_kill || d1_busy || d1_clean || d1_clean_wait || (!d1_first_q && !d1_owned));
  assign d1_go = d1_valid_q && d1_owned && !d1_kill && !d1_busy && !(d1_tx && d1_dirty);
  assign d1_to_queue = d1_go & (|slot_free);

  assign dr_tag_line_o = d1_line;
  assign dr_miss_valid_o = d1_needs_miss;
  assign dr_miss_o.line = d1_line;
  assign dr_miss_o.upgrade = |(d1_way_hot & d1_set_shared);
  assign dr_miss_o.way = d1_way;
  assign dr_miss_o.tx = d1_tx;

  assign dr_clean_valid_o = d1_clean;
  assign dr_clean_line_o = d1_line;
  assign dr_clean_way_o = d1_way;

  // an entry turned away for a clean copy rests before its next pass
  assign d1_release_o = d1_cancel | d1_needs_miss;
  assign d1_release_entry_o = d1_entry_q;
  assign d1_release_wait_o = d1_needs_miss & dr_miss_ready_i;
  assign d1_release_mshr_o = dr_miss_id_i;
  assign d1_release_rest_o = d1_valid_q && !d1_kill && (d1_busy || d1_clean || d1_clean_wait);
  assign d1_free = ~d1_valid_q | d1_to_queue | d1_release_o;

  assign dr_d1_valid_o = d1_valid_q;
  assign dr_d1_line_o = d1_line;
  assign dr_d1_tx_o = d1_valid_q & d1_tx;

  // queue slot state
  logic [Slots-1:0][RowAddrWidth-1:0] slot_row;
  logic [Slots-1:0][SetWidth-1:0] slot_set;
  logic [Slots-1:0] slot_tx;
  logic [Slots-1:0] slot_kill;
  logic [Slots-1:0] slot_live;
  logic [Slots-1:0] slot_head;
  logic [Slots-1:0] slot_load_on;
  logic [Slots-1:0] slot_forced;
  logic [Slots-1:0] slot_urgent;
  logic [Slots-1:0] rd_ready;
  logic [Slots-1:0] wr_ready;
  logic [Slots-1:0][Slots-1:0] same_way;
  adl_mesi_e [Slots-1:0] slot_mesi;
  logic [Slots-1:0] slot_w;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_row[s] = entry_row_i[slot_entry_q[s]];
      slot_set[s] = slot_row[s][RowSelWidth+:SetWidth];
      slot_tx[s] = entry_tx_i[slot_entry_q[s]];
      slot_mesi[s] = line_state_i[slot_set[s]][slot_way_q[s]].mesi;
      slot_w[s] = line_state_i[slot_set[s]][slot_way_q[s]].w;
      slot_kill[s] = !(slot_mesi[s] inside {MesiE, MesiM}) ||
          (slot_tx[s] && slot_mesi[s] == MesiM && !slot_w[s]) ||
          (snp_s2_valid_i && snp_s2_set_i == slot_set[s] && snp_s2_way_i == slot_way_q[s]) ||
          (victim_inval_valid_i && victim_inval_set_i == slot_set[s] &&
           victim_inval_way_i == slot_way_q[s]);
      slot_live[s] = slot_valid_q[s] && !slot_dead_q[s] && !slot_kill[s] && !tx_abort_i;
      slot_load_on[s] = ld_data_req_i && ld_data_way_i == slot_way_q[s];
      for (int t = 0; t < Slots; t++) begin
        same_way[s][t] = slot_way_q[s] == slot_way_q[t];
      end
    end
    // only the oldest drain of a way counts lost cycles and can go ahead of the load
    for (int s = 0; s < Slots; s++) begin
      slot_head[s] = slot_valid_q[s] && !slot_dead_q[s];
      for (int t = 0; t < Slots; t++) begin
        if (slot_valid_q[t] && !slot_dead_q[t] && slot_older_q[t][s] && same_way[s][t]) begin
          slot_head[s] = 1'b0;
        end
      end
      rd_ready[s] = slot_live[s] && !slot_write_q[s];
      wr_ready[s] = slot_live[s] && slot_write_q[s] && !drain_block_i[slot_entry_q[s]];
      slot_urgent[s] = slot_head[s] && slot_lost_q[s] == LostLimit;
      slot_forced[s] = slot_head[s] && (rd_ready[s] || wr_ready[s]) &&
          (slot_lost_q[s] == LostLimit || (occupied_high_i && slot_lost_q[s] != '0));
    end
  end

  // oldest of a set of slots
  function automatic logic [Slots-1:0] oldest(input logic [Slots-1:0] candidates,
                                               input logic [Slots-1:0][Slots-1:0] older);
    for (int s = 0; s < Slots; s++) begin
      oldest[s] = candidates[s];
      for (int t = 0; t < Slots; t++) begin
        if (candidates[t] && older[t][s]) begin
          oldest[s] = 1'b0;
        end
      end
    end
  endfunction

  // Port choice. A forced drain takes its port whatever the load does. Any other
  // drain is chosen only on a way that neither the load nor the other port uses in
  // this cycle, so it never costs the load a replay. The load way arrives late,
  // which is why the forced choice is made from flops alone.
  logic [Slots-1:0] dead_pick;
  logic dead_any;
  logic [Slots-1:0] wr_forced_pick;
  logic [Slots-1:0] rd_forced_pick;
  logic [Slots-1:0] wr_free;
  logic [Slots-1:0] rd_free;
  logic [Slots-1:0] wr_pick;
  logic [Slots-1:0] rd_pick;
  logic [Slots-1:0] wr_way_taken;
  logic [Slots-1:0] rd_way_taken;
  logic wr_forced_any;
  logic rd_forced_any;
  logic [SlotIdWidth-1:0] wr_slot;
  logic [SlotIdWidth-1:0] rd_slot;
  logic [Slots-1:0] rd_granted;
  logic [Slots-1:0] wr_granted;
  logic written;

  // a dead slot is released through the write port's release, so it blocks writes
  assign dead_any = |(slot_valid_q & slot_dead_q);

  always_comb begin
    dead_pick = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (slot_valid_q[s] && slot_dead_q[s]) begin
        dead_pick = '0;
        dead_pick[s] = 1'b1;
      end
    end
  end

  assign wr_forced_any = |(slot_forced & wr_ready) & ~dead_any;
  assign rd_forced_any = |(slot_forced & rd_ready);
  assign wr_forced_pick = oldest(slot_forced & wr_ready, slot_older_q);
  assign rd_forced_pick = oldest(slot_forced & rd_ready, slot_older_q);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      wr_way_taken[s] = rd_forced_any && |(rd_forced_pick & same_way[s]);
    end
  end

  assign wr_free = wr_ready & ~slot_load_on & ~wr_way_taken;
  assign wr_pick = dead_any ? '0 : wr_forced_any ? wr_forced_pick : oldest(wr_free, slot_older_q);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      rd_way_taken[s] = |(wr_pick & same_way[s]);
    end
  end

  assign rd_free = rd_ready & ~slot_load_on & ~rd_way_taken;
  assign rd_pick = rd_forced_any ? rd_forced_pick : oldest(rd_free, slot_older_q);
  assign wr_slot = slot_index(wr_pick);
  assign rd_slot = slot_index(rd_pick);

  // row read
  assign dr_data_rd_req_o = |rd_pick;
  assign dr_data_rd_way_o = slot_way_q[rd_slot];
  assign dr_data_rd_row_o = slot_row[rd_slot][DataMacroAddrWidth-1:0];
  assign rd_granted = dr_data_rd_gnt_i ? rd_pick : '0;

  // the read row is valid only in the cycle after the grant, so the merge is kept
  logic [EntryIdWidth-1:0] merge_entry;
  row_bytes_t merge_read;
  row_bytes_t merged;

  assign merge_entry = slot_entry_q[slot_index(slot_first_q)];
  assign merge_read  = dr_data_rdata_i;

  always_comb begin
    for (int b = 0; b < RowBytes; b++) begin
      merged[b] = entry_mask_i[merge_entry][b] ? entry_data_i[merge_entry][b*8+:8] : merge_read[b];
    end
  end

  // row write
  assign dr_data_wr_req_o = |wr_pick;
  assign dr_data_wr_way_o = slot_way_q[wr_slot];
  assign dr_data_wr_row_o = slot_row[wr_slot][DataMacroAddrWidth-1:0];
  assign dr_data_wdata_o = slot_first_q[wr_slot] ? merged : slot_data_q[wr_slot];
  assign wr_granted = dr_data_wr_gnt_i ? wr_pick : '0;
  assign written = |wr_granted;

  assign dr_write_valid_o = written;
  assign dr_write_set_o = slot_set[wr_slot];
  assign dr_write_way_o = slot_way_q[wr_slot];
  assign dr_write_tx_o = slot_tx[wr_slot];

  assign d2_release_o = written | dead_any;
  assign d2_release_entry_o = dead_any ? slot_entry_q[slot_index(dead_pick)] : slot_entry_q[wr_slot];
  assign d2_release_done_o = written;

  assign dr_d2_valid_o = written;
  assign dr_d2_line_o = slot_row[wr_slot][RowAddrWidth-1:RowSelWidth];
  assign dr_d2_tx_o = written & slot_tx[wr_slot];

  // urgency from flops only, because adl_data uses it in the same cycle as the requests
  assign dr_data_urgent_o = (rd_forced_any && |(rd_forced_pick & slot_urgent)) ||
      (wr_forced_any && |(wr_forced_pick & slot_urgent));
  assign dr_data_pressure_o = occupied_high_i && (rd_forced_any || wr_forced_any);

  assign busy_o = d0_valid_q | d1_valid_q | (|slot_valid_q);

  // slot allocation, lowest free slot
  always_comb begin
    slot_free = ~slot_valid_q;
    slot_alloc = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        slot_alloc = '0;
        slot_alloc[s] = d1_to_queue;
      end
    end
  end

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d0_valid_q <= 1'b0;
      d0_entry_q <= '0;
      d1_valid_q <= 1'b0;
      d1_first_q <= 1'b0;
      d1_entry_q <= '0;
      d1_way_q   <= '0;
    end else begin
      if (pick_valid_i && pick_ready_o) begin
        d0_valid_q <= 1'b1;
        d0_entry_q <= pick_entry_i;
      end else if (d0_advance || tx_abort_i) begin
        d0_valid_q <= 1'b0;
      end

      if (d0_advance) begin
        d1_valid_q <= 1'b1;
        d1_first_q <= 1'b1;
        d1_entry_q <= d0_entry_q;
      end else if (d1_free) begin
        d1_valid_q <= 1'b0;
      end else begin
        d1_first_q <= 1'b0;
        d1_way_q   <= d1_way_hot;
      end
    end
  end

  // queue registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_dead_q  <= '0;
      slot_write_q <= '0;
      slot_first_q <= '0;
      slot_entry_q <= '0;
      slot_way_q   <= '0;
      slot_lost_q  <= '0;
      slot_older_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        slot_first_q[s] <= rd_granted[s];
        if (tx_abort_i) begin
          slot_valid_q[s] <= 1'b0;
        end else if (slot_alloc[s]) begin
          slot_valid_q[s] <= 1'b1;
          slot_dead_q[s]  <= 1'b0;
          slot_write_q[s] <= d1_full;
          slot_entry_q[s] <= d1_entry_q;
          slot_way_q[s]   <= d1_way;
          slot_lost_q[s]  <= '0;
        end else if (slot_valid_q[s]) begin
          if (wr_granted[s] || (!written && dead_pick[s])) begin
            slot_valid_q[s] <= 1'b0;
          end
          if (slot_kill[s]) begin
            slot_dead_q[s] <= 1'b1;
          end
          if (rd_granted[s]) begin
            slot_write_q[s] <= 1'b1;
          end
          if (!slot_head[s] || rd_granted[s] || wr_granted[s]) begin
            slot_lost_q[s] <= '0;
          end else if ((rd_ready[s] || wr_ready[s]) &&
                       ((rd_pick[s] || wr_pick[s]) || slot_load_on[s]) &&
                       slot_lost_q[s] != LostLimit) begin
            slot_lost_q[s] <= slot_lost_q[s] + LostWidth'(1);
          end
        end
        for (int t = 0; t < Slots; t++) begin
          if (slot_alloc[t]) begin
            slot_older_q[s][t] <= slot_valid_q[s] && !wr_granted[s] &&
                !(!written && dead_pick[s]);
          end else if (slot_alloc[s]) begin
            slot_older_q[s][t] <= 1'b0;
          end
        end
      end
    end
  end

  // row data has no reset, the slot state qualifies it
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (slot_alloc[s]) begin
        slot_data_q[s] <= entry_data_i[d1_entry_q];
      end else if (slot_first_q[s]) begin
        slot_data_q[s] <= merged;
      end
    end
  end

  // assertions
  logic [Slots-1:0] slot_entry_clash;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_entry_clash[s] = slot_valid_q[s] &&
          ((d0_valid_q && d0_entry_q == slot_entry_q[s]) ||
           (d1_valid_q && d1_entry_q == slot_entry_q[s]));
      for (int t = 0; t < Slots; t++) begin
        if (s != t && slot_valid_q[s] && slot_valid_q[t] && slot_entry_q[s] == slot_entry_q[t])
        begin
          slot_entry_clash[s] = 1'b1;
        end
      end
    end
  end

  a_d0_valid_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d0_valid_q |-> !$isunknown(d0_entry_q))
  else $error("d0 entry unknown");

  a_d0_d1_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d0_valid_q && d1_valid_q |-> d0_entry_q != d1_entry_q)
  else $error("one entry in d0 and d1");

  a_slot_entries_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_entry_clash == '0)
  else $error("one entry in two drain stages or slots");

  a_d1_tag_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q && d1_first_q |-> $past(
      dr_tag_req_o && dr_tag_gnt_i
  ) && $past(
      dr_tag_set_o
  ) == line_set(
      dr_tag_line_o
  ))
  else $error("drain in its first d1 cycle without a tag read of its set");

  a_tag_read_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_tag_req_o && dr_tag_gnt_i |-> d0_advance)
  else $error("granted tag read without the entry entering d1");

  a_d1_retry_has_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q && !d1_first_q |-> $onehot(
      d1_way_q
  ))
  else $error("retried d1 without a way");

  a_hit_way_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q && d1_first_q |-> $onehot0(
      dr_tag_hit_way_i
  ))
  else $error("tag copy 1 returned several hit ways");

  a_picks_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0(rd_pick) && $onehot0(wr_pick) && $onehot0(slot_first_q))
  else $error("two slots on one port");

  a_read_write_ways_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_data_rd_req_o && dr_data_wr_req_o |-> dr_data_rd_way_o != dr_data_wr_way_o)
  else $error("drain read and write on one way");

  a_one_forced_per_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_forced_any && wr_forced_any) |->
                   slot_way_q[slot_index(rd_forced_pick)] != slot_way_q[slot_index(wr_forced_pick)])
  else $error("two forced drains on one way");

  a_free_avoids_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(!rd_forced_any && |(rd_pick & slot_load_on)) &&
                   !(!wr_forced_any && |(wr_pick & slot_load_on)))
  else $error("drain that is not forced chose the load's way");

  a_read_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_data_rd_req_o |-> slot_mesi[rd_slot] inside {MesiE, MesiM})
  else $error("drain read of a line that is not E or M");

  a_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_write_valid_o |->
                   line_state_i[dr_write_set_o][dr_write_way_o].mesi inside {MesiE, MesiM})
  else $error("drain wrote a line that is not E or M");

  a_write_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_write_valid_o |-> dr_data_wr_gnt_i)
  else $error("drain write reported without a grant");

  a_write_not_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_data_wr_req_o |-> !drain_block_i[slot_entry_q[wr_slot]])
  else $error("drain wrote an entry held for a waiting load");

  a_no_write_on_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_abort_i |-> !dr_data_wr_req_o && !dr_data_rd_req_o && !dr_tag_req_o &&
                   !dr_miss_valid_o && !dr_clean_valid_o)
  else $error("drain request in the abort cycle");

  a_abort_empties_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_abort_i |=> !d0_valid_q && !d1_valid_q && slot_valid_q == '0)
  else $error("drain left in d0, d1 or the queue after the abort");

  a_urgent_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dr_data_urgent_o, dr_data_pressure_o, dr_data_rd_req_o, dr_data_wr_req_o}
  ))
  else $error("urgent unknown");

  // clean copies
  a_clean_dirty_tx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_clean_valid_o |-> d1_tx && d1_valid_q &&
                   line_state_i[d1_set][dr_clean_way_o].mesi == MesiM &&
                   !line_state_i[d1_set][dr_clean_way_o].w)
  else $error("clean copy asked for a line that is not M with W clear");

  a_clean_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_clean_valid_o |-> d1_release_o && !d1_to_queue && !dr_miss_valid_o)
  else $error("drain went on after asking for a clean copy");

  a_clean_queue_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_clean_valid_o |-> d1_line_queued == '0)
  else $error("clean copy asked for a line with a queued drain");

  a_busy_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d1_valid_q && dr_clean_busy_i |->
                   d1_release_o && !d1_to_queue && !dr_miss_valid_o && !dr_clean_valid_o)
  else $error("drain went on while its line has a write-back entry");

  a_tx_write_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_write_valid_o && dr_write_tx_o |->
                   line_state_i[dr_write_set_o][dr_write_way_o].mesi == MesiE ||
                   line_state_i[dr_write_set_o][dr_write_way_o].w)
  else $error("transactional drain wrote a dirty line with W clear");

  a_plain_write_no_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_write_valid_o && !dr_write_tx_o |->
                   !line_state_i[dr_write_set_o][dr_write_way_o].w)
  else $error("plain drain wrote a line of the write set");

  a_clean_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dr_clean_valid_o, dr_d1_tx_o, dr_d2_tx_o}
  ))
  else $error("clean request or drain mark unknown");

  // queue
  c_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &slot_valid_q);

  c_queue_read_and_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |rd_granted && |wr_granted);

  c_queue_way_blocked_other_goes :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    |(rd_ready & slot_load_on) && |rd_granted && !rd_forced_any);

  c_queue_dead_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dead_any);

  c_queue_clean_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d1_clean_wait);

  // urgent drains
  c_drain_urgent_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_data_urgent_o);

  c_drain_urgent_occupancy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dr_data_pressure_o && !dr_data_urgent_o && (dr_data_rd_req_o || dr_data_wr_req_o));

  // abort with a drain in each stage
  c_abort_drain_d0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && d0_valid_q);

  c_abort_drain_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && d1_valid_q);

  c_abort_drain_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && |slot_valid_q);

  // transactional drains and clean copies
  c_drain_clean_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_clean_valid_o && dr_clean_ready_i);

  c_drain_clean_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_clean_valid_o && !dr_clean_ready_i);

  c_drain_busy_tx :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q && dr_clean_busy_i && d1_tx);

  c_drain_busy_plain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q && dr_clean_busy_i && !d1_tx);

  c_drain_tx_write_exclusive :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dr_write_valid_o && dr_write_tx_o &&
    line_state_i[dr_write_set_o][dr_write_way_o].mesi == MesiE);

  c_drain_tx_write_modified :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dr_write_valid_o && dr_write_tx_o &&
    line_state_i[dr_write_set_o][dr_write_way_o].mesi == MesiM);

  c_drain_tx_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_miss_valid_o && dr_miss_o.tx);

  // snoop in s2 on the drained line
  c_snoop_s2_drain_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    d1_valid_q && snp_s2_valid_i && snp_s2_set_i == d1_set && d1_way_hot[snp_s2_way_i]);

  c_snoop_s2_drain_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    slot_valid_q[0] && !slot_dead_q[0] && snp_s2_valid_i && snp_s2_set_i == slot_set[0] &&
    snp_s2_way_i == slot_way_q[0]);

  c_victim_drain_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    victim_inval_valid_i && slot_valid_q[0] && !slot_dead_q[0] &&
    victim_inval_set_i == slot_set[0] && victim_inval_way_i == slot_way_q[0]);

endmodule
