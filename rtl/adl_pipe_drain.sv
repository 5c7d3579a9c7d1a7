module adl_pipe_drain
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    localparam int unsigned Entries = Cfg.StoreBufferEntries,
    localparam int unsigned EntryIdWidth = $clog2(Cfg.StoreBufferEntries),
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned RowAddrWidth = DwAddrWidth - 1,
    localparam int unsigned QueueSlots = 4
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

    // results back to the entries
    output logic                    d1_release_o,
    output logic [EntryIdWidth-1:0] d1_release_entry_o,
    output logic                    d1_release_wait_o,
    output logic [     MshrIdW-1:0] d1_release_mshr_o,
    output logic                    d1_release_rest_o,
    output logic [     Entries-1:0] queue_free_o,
    output logic [     Entries-1:0] queue_retry_o,
    output logic [     Entries-1:0] queue_held_o,
    input  logic                    pressure_i,

    // line state of the d1 set
    output logic            [SetWidth-1:0] dr_d1_state_set_o,
    input  adl_line_state_t [ NumWays-1:0] dr_d1_state_i,

    // tag copy 1, granted by the same rule as in adl_tag
    output logic                            dr_tag_req_o,
    output logic [            SetWidth-1:0] dr_tag_set_o,
    input  logic                            snp_tag_req_i,
    input  logic                            fill_tag_wr_req_i,
    input  logic                            fill_tag_rd_req_i,
    output logic [       LineAddrWidth-1:0] dr_tag_line_o,
    input  logic [             NumWays-1:0] dr_tag_hit_way_i,
    output logic [                     1:0] dr_write_valid_o,
    output logic [1:0][         SetWidth-1:0] dr_write_set_o,
    output logic [1:0][         WayWidth-1:0] dr_write_way_o,
    output logic [                     1:0] dr_write_tx_o,

    // data array
    input  logic [             NumWays-1:0]           snp_resv_ways_i,
    input  logic [             NumWays-1:0]           fill_resv_ways_i,
    input  logic                                      ld_data_req_i,
    input  logic [            WayWidth-1:0]           ld_data_way_i,
    input  logic                                      ld_data_urgent_i,
    output logic                                      ld_data_gnt_o,
    output logic [                     1:0]           dr_data_rd_req_o,
    output logic [1:0][          WayWidth-1:0]        dr_data_rd_way_o,
    output logic [1:0][DataMacroAddrWidth-1:0]        dr_data_rd_row_o,
    output logic [                     1:0]           dr_data_rd_urgent_o,
    input  logic [1:0][           RowBits-1:0]        dr_data_rdata_i,
    output logic [                     1:0]           dr_data_wr_req_o,
    output logic [1:0][          WayWidth-1:0]        dr_data_wr_way_o,
    output logic [1:0][DataMacroAddrWidth-1:0]        dr_data_wr_row_o,
    output logic [1:0][           RowBits-1:0]        dr_data_wdata_o,
    output logic [                     1:0]           dr_data_wr_urgent_o,
    output logic                                      dr_data_pressure_o,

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
    output logic                                 dr_d1_valid_o,
    output logic [          LineAddrWidth-1:0]   dr_d1_line_o,
    output logic                                 dr_d1_tx_o,
    output logic [QueueSlots-1:0]                dr_q_valid_o,
    output logic [QueueSlots-1:0][LineAddrWidth-1:0] dr_q_line_o,
    output logic [QueueSlots-1:0]                dr_q_tx_o,
    input  logic                                 snp_s2_valid_i,
    input  logic [               SetWidth-1:0]   snp_s2_set_i,
    input  logic [               WayWidth-1:0]   snp_s2_way_i,

    // victim invalidate and fill install
    input logic                victim_inval_valid_i,
    input logic [SetWidth-1:0] victim_inval_set_i,
    input logic [WayWidth-1:0] victim_inval_way_i,
    input logic                fill_inst_valid_i,
    input logic [SetWidth-1:0] fill_inst_set_i,
    input logic [WayWidth-1:0] fill_inst_way_i,

    input  logic tx_abort_i,
    output logic busy_o
);

  localparam int unsigned RoomWidth = $clog2(QueueSlots + 1);

  function automatic logic [WayWidth-1:0] way_index(input logic [NumWays-1:0] onehot);
    way_index = '0;
    for (int w = 0; w < NumWays; w++) begin
      if (onehot[w]) begin
        way_index = way_index | WayWidth'(w);
      end
    end
  endfunction

  logic d0_valid_q;
  logic [EntryIdWidth-1:0] d0_entry_q;
  logic d1_valid_q;
  logic [EntryIdWidth-1:0] d1_entry_q;
  logic [SetWidth-1:0] d1_set_q;

  logic [RoomWidth-1:0] room;
  logic [QueueSlots-1:0] slot_valid;
  logic [QueueSlots-1:0][LineAddrWidth-1:0] slot_line;
  logic queue_busy;

  // d0: tag copy 1 read
  // D0 reads copy 1 only while the queue can take the entry in D1 and its own,
  // so a D1 hit never waits for a slot. The check uses the room at the start
  // of the cycle, which keeps the load's hit way out of the tag request, and
  // D0 picks whenever it is free, so a picked entry waits in D0 for room.
  logic dr_tag_gnt;
  logic d0_advance;
  logic d0_room;

  assign d0_room = room > RoomWidth'(d1_valid_q);
  assign dr_tag_req_o = d0_valid_q & ~tx_abort_i & d0_room;
  assign dr_tag_set_o = entry_row_i[d0_entry_q][RowSelWidth+:SetWidth];
  assign dr_tag_gnt = ~snp_tag_req_i & ~fill_tag_wr_req_i & ~fill_tag_rd_req_i;
  assign d0_advance = dr_tag_req_o & dr_tag_gnt;
  assign pick_ready_o = ~tx_abort_i & (~d0_valid_q | d0_advance);

  // d1: compare, then queue or miss
  logic [RowAddrWidth-1:0] d1_row;
  logic [LineAddrWidth-1:0] d1_line;
  logic [SetWidth-1:0] d1_set;
  logic [NumWays-1:0] d1_way_hot;
  logic [WayWidth-1:0] d1_way;
  logic [NumWays-1:0] d1_set_owned;
  logic [NumWays-1:0] d1_set_shared;
  logic [NumWays-1:0] d1_set_dirty;
  logic [NumWays-1:0] d1_kill_hot;
  logic d1_line_queued;
  logic d1_tx;
  logic d1_owned;
  logic d1_dirty;
  logic d1_kill;
  logic d1_busy;
  logic d1_clean_ask;
  logic d1_clean;
  logic d1_clean_wait;
  logic d1_go;
  logic d1_needs_miss;
  logic d1_cancel;

  assign d1_row = entry_row_i[d1_entry_q];
  assign d1_line = d1_row[RowAddrWidth-1:RowSelWidth];
  assign d1_set = d1_row[RowSelWidth+:SetWidth];
  assign d1_way_hot = dr_tag_hit_way_i;
  assign d1_way = way_index(d1_way_hot);

  // the state read takes the set from a flop, which holds the entry's row while it is in d1
  assign dr_d1_state_set_o = d1_set_q;

  // the state and kill vectors of the set come from flops, so the late hit way only
  // passes an and-or
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      d1_set_owned[w] = dr_d1_state_i[w].mesi inside {MesiE, MesiM};
      d1_set_shared[w] = dr_d1_state_i[w].mesi == MesiS;
      d1_set_dirty[w] = dr_d1_state_i[w].mesi == MesiM && !dr_d1_state_i[w].w;
      d1_kill_hot[w] =
          (snp_s2_valid_i && snp_s2_set_i == d1_set && snp_s2_way_i == WayWidth'(w)) ||
          (victim_inval_valid_i && victim_inval_set_i == d1_set &&
           victim_inval_way_i == WayWidth'(w));
    end
    d1_line_queued = 1'b0;
    for (int s = 0; s < QueueSlots; s++) begin
      if (slot_valid[s] && slot_line[s] == d1_line) begin
        d1_line_queued = 1'b1;
      end
    end
  end

  assign d1_tx = entry_tx_i[d1_entry_q];
  assign d1_owned = |(d1_way_hot & d1_set_owned);
  assign d1_dirty = |(d1_way_hot & d1_set_dirty);
  assign d1_kill = tx_abort_i || (|(d1_way_hot & d1_kill_hot));
  assign d1_busy = dr_clean_busy_i;

  // A transactional store never writes a dirty line whose W is clear. It asks
  // for a clean copy and comes back after the WB_ACK has made the line E, so the
  // home node keeps the value from before the transaction. A queued write of the
  // line would land in the middle of the copy, so the request waits until none is left.
  assign d1_clean_ask = d1_valid_q && d1_tx && d1_owned && d1_dirty && !d1_kill && !d1_busy;
  assign d1_clean = d1_clean_ask && !d1_line_queued;
  assign d1_clean_wait = d1_clean_ask && d1_line_queued;

  // owned and killed ways are folded before the late hit way is applied
  assign d1_needs_miss = d1_valid_q && !tx_abort_i && !d1_busy &&
                         !(|(d1_way_hot & (d1_set_owned | d1_kill_hot)));
  assign d1_cancel = d1_valid_q && (d1_kill || d1_busy || d1_clean_ask);
  assign d1_go = d1_valid_q && d1_owned && !d1_kill && !d1_busy && !(d1_tx && d1_dirty);

  assign dr_tag_line_o = d1_line;
  assign dr_miss_valid_o = d1_needs_miss;
  assign dr_miss_o.line = d1_line;
  assign dr_miss_o.upgrade = |(d1_way_hot & d1_set_shared);
  assign dr_miss_o.way = d1_way;
  assign dr_miss_o.tx = d1_tx;

  assign dr_clean_valid_o = d1_clean;
  assign dr_clean_line_o = d1_line;
  assign dr_clean_way_o = d1_way;

  // An entry turned away for a clean copy or by a full miss unit rests before its
  // next pass. Younger entries bound to installed fills must get the drain meanwhile,
  // because COMP_ACK waits for them and the MSHRs are freed only after COMP_ACK.
  assign d1_release_o = d1_cancel | d1_needs_miss;
  assign d1_release_entry_o = d1_entry_q;
  assign d1_release_wait_o = d1_needs_miss & dr_miss_ready_i;
  assign d1_release_mshr_o = dr_miss_id_i;
  assign d1_release_rest_o = d1_valid_q && !d1_kill &&
                             (d1_busy || d1_clean_ask || (d1_needs_miss && !dr_miss_ready_i));

  assign dr_d1_valid_o = d1_valid_q;
  assign dr_d1_line_o = d1_line;
  assign dr_d1_tx_o = d1_valid_q & d1_tx;

  // queue
  adl_pipe_dqueue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enq_valid_i         (d1_go),
      .enq_entry_i         (d1_entry_q),
      .enq_row_i           (d1_row),
      .enq_way_i           (d1_way),
      .enq_tx_i            (d1_tx),
      .enq_mask_i          (entry_mask_i[d1_entry_q]),
      .enq_data_i          (entry_data_i[d1_entry_q]),
      .room_o              (room),
      .snp_resv_ways_i     (snp_resv_ways_i),
      .fill_resv_ways_i    (fill_resv_ways_i),
      .ld_req_i            (ld_data_req_i),
      .ld_way_i            (ld_data_way_i),
      .ld_urgent_i         (ld_data_urgent_i),
      .pressure_i          (pressure_i),
      .ld_gnt_o            (ld_data_gnt_o),
      .rd_req_o            (dr_data_rd_req_o),
      .rd_way_o            (dr_data_rd_way_o),
      .rd_row_o            (dr_data_rd_row_o),
      .rd_urgent_o         (dr_data_rd_urgent_o),
      .rd_rdata_i          (dr_data_rdata_i),
      .wr_req_o            (dr_data_wr_req_o),
      .wr_way_o            (dr_data_wr_way_o),
      .wr_row_o            (dr_data_wr_row_o),
      .wr_data_o           (dr_data_wdata_o),
      .wr_urgent_o         (dr_data_wr_urgent_o),
      .write_valid_o       (dr_write_valid_o),
      .write_set_o         (dr_write_set_o),
      .write_way_o         (dr_write_way_o),
      .write_tx_o          (dr_write_tx_o),
      .free_o              (queue_free_o),
      .retry_o             (queue_retry_o),
      .queued_o            (queue_held_o),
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
      .slot_valid_o        (slot_valid),
      .slot_line_o         (slot_line),
      .slot_tx_o           (dr_q_tx_o),
      .busy_o              (queue_busy)
  );

  assign dr_q_valid_o = slot_valid;
  assign dr_q_line_o = slot_line;
  assign dr_data_pressure_o = pressure_i;

  assign busy_o = d0_valid_q | d1_valid_q | queue_busy;

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d0_valid_q <= 1'b0;
      d0_entry_q <= '0;
      d1_valid_q <= 1'b0;
      d1_entry_q <= '0;
      d1_set_q   <= '0;
    end else begin
      if (pick_valid_i && pick_ready_o) begin
        d0_valid_q <= 1'b1;
        d0_entry_q <= pick_entry_i;
      end else if (d0_advance || tx_abort_i) begin
        d0_valid_q <= 1'b0;
      end

      d1_valid_q <= d0_advance;
      if (d0_advance) begin
        d1_entry_q <= d0_entry_q;
        d1_set_q   <= dr_tag_set_o;
      end
    end
  end

  // assertions
  a_d0_valid_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d0_valid_q |-> !$isunknown(d0_entry_q))
  else $error("d0 entry unknown");

  a_d0_d1_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d0_valid_q && d1_valid_q |-> d0_entry_q != d1_entry_q)
  else $error("one entry in d0 and d1");

  a_d1_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(d1_valid_q && queue_held_o[d1_entry_q]) &&
                   !(d0_valid_q && queue_held_o[d0_entry_q]))
  else $error("one entry in d0 or d1 and in the queue");

  a_d1_tag_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q |-> $past(
      dr_tag_req_o && dr_tag_gnt
  ) && $past(
      dr_tag_set_o
  ) == line_set(
      dr_tag_line_o
  ))
  else $error("drain in d1 without a tag read of its set");

  a_d1_set_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q |-> d1_set_q == d1_set)
  else $error("d1 set flop does not match the entry's row");

  a_hit_way_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q |-> $onehot0(
      dr_tag_hit_way_i
  ))
  else $error("tag copy 1 returned several hit ways");

  a_d1_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_go |-> room != '0)
  else $error("d1 hit found the queue full");

  a_room_covers_d1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room >= RoomWidth'(d1_valid_q))
  else $error("queue room below the entry in d1");

  a_no_request_on_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_abort_i |-> dr_data_wr_req_o == '0 && dr_data_rd_req_o == '0 &&
                   !dr_tag_req_o && !dr_miss_valid_o && !dr_clean_valid_o && !d1_go)
  else $error("drain request in the abort cycle");

  a_abort_empties_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_abort_i |=> !d0_valid_q && !d1_valid_q && !queue_busy)
  else $error("drain left in d0, d1 or the queue after the abort");

  // clean copies
  a_clean_dirty_tx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_clean_valid_o |-> d1_tx && d1_valid_q &&
                   dr_d1_state_i[dr_clean_way_o].mesi == MesiM &&
                   !dr_d1_state_i[dr_clean_way_o].w)
  else $error("clean copy asked for a line that is not M with W clear");

  a_clean_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_clean_valid_o |-> d1_release_o && !d1_go && !dr_miss_valid_o)
  else $error("drain went on after asking for a clean copy");

  a_clean_queue_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_clean_valid_o |-> !d1_line_queued)
  else $error("clean copy asked for a line with a queued drain");

  a_busy_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d1_valid_q && dr_clean_busy_i |->
                   d1_release_o && !d1_go && !dr_miss_valid_o && !dr_clean_valid_o)
  else $error("drain went on while its line has a write-back entry");

  a_enq_tx_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d1_go && d1_tx |-> dr_d1_state_i[d1_way].mesi == MesiE || dr_d1_state_i[d1_way].w)
  else $error("transactional drain queued on a dirty line with W clear");

  a_enq_plain_no_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d1_go && !d1_tx |-> !dr_d1_state_i[d1_way].w)
  else $error("plain drain queued on a line of the write set");

  a_clean_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dr_clean_valid_o, dr_d1_tx_o, dr_q_tx_o, dr_write_valid_o}
  ))
  else $error("clean request or drain mark unknown");

  // abort with a drain in each stage
  c_abort_drain_d0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && d0_valid_q);

  c_abort_drain_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && d1_valid_q);

  c_abort_drain_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && queue_busy);

  // transactional drains and clean copies
  c_drain_clean_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_clean_valid_o && dr_clean_ready_i);

  c_drain_clean_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_clean_valid_o && !dr_clean_ready_i);

  c_drain_clean_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d1_clean_wait);

  c_drain_busy_tx :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q && dr_clean_busy_i && d1_tx);

  c_drain_busy_plain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q && dr_clean_busy_i && !d1_tx);

  c_drain_tx_queued_exclusive :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    d1_go && d1_tx && dr_d1_state_i[d1_way].mesi == MesiE);

  c_drain_tx_queued_modified :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    d1_go && d1_tx && dr_d1_state_i[d1_way].mesi == MesiM);

  c_drain_tx_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_miss_valid_o && dr_miss_o.tx);

  // snoop in s2 on the drained line
  c_snoop_s2_drain_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    d1_valid_q && snp_s2_valid_i && snp_s2_set_i == d1_set && d1_way_hot[snp_s2_way_i]);

  c_tag_read_held_by_room :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d0_valid_q && !tx_abort_i && !d0_room);

endmodule
