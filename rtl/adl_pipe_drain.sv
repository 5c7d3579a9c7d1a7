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

    // line state of the d1 and d2 sets
    output logic            [SetWidth-1:0] dr_d1_state_set_o,
    input  adl_line_state_t [ NumWays-1:0] dr_d1_state_i,
    output logic            [SetWidth-1:0] dr_d2_state_set_o,
    input  adl_line_state_t [ NumWays-1:0] dr_d2_state_i,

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

    input  logic tx_abort_i,
    output logic busy_o
);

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

  logic d0_valid_q;
  logic [EntryIdWidth-1:0] d0_entry_q;
  logic d1_valid_q;
  logic d1_first_q;
  logic [EntryIdWidth-1:0] d1_entry_q;
  logic [NumWays-1:0] d1_way_q;
  logic [SetWidth-1:0] d1_set_q;
  logic [LostWidth-1:0] d1_lost_q;
  logic d2_valid_q;
  logic d2_first_q;
  logic [EntryIdWidth-1:0] d2_entry_q;
  logic [WayWidth-1:0] d2_way_q;
  logic [SetWidth-1:0] d2_set_q;
  logic [LostWidth-1:0] d2_lost_q;
  logic [RowBits-1:0] d2_row_q;

  logic d1_free;
  logic d2_free;

  // d0: tag copy 1 read
  logic d0_advance;

  // copy 1 is read only when d1 frees, so the compare in the next cycle is this entry's
  assign dr_tag_req_o = d0_valid_q & ~tx_abort_i & d1_free;
  assign dr_tag_set_o = entry_row_i[d0_entry_q][RowSelWidth+:SetWidth];
  assign d0_advance   = dr_tag_req_o & dr_tag_gnt_i & d1_free;
  assign pick_ready_o = ~tx_abort_i & (~d0_valid_q | d0_advance);

  // d1: compare, then row read or miss
  logic [RowAddrWidth-1:0] d1_row;
  logic [SetWidth-1:0] d1_set;
  logic [NumWays-1:0] d1_way_hot;
  logic [WayWidth-1:0] d1_way;
  logic [NumWays-1:0] d1_set_owned;
  logic [NumWays-1:0] d1_set_shared;
  logic [NumWays-1:0] d1_set_dirty;
  logic [NumWays-1:0] d1_kill_hot;
  logic d1_tx;
  logic d1_owned;
  logic d1_dirty;
  logic d1_kill;
  logic d1_busy;
  logic d1_clean;
  logic d1_full;
  logic d1_go;
  logic d1_needs_miss;
  logic d1_cancel;
  logic d1_to_d2;

  assign d1_row = entry_row_i[d1_entry_q];
  assign d1_set = d1_row[RowSelWidth+:SetWidth];
  assign d1_way_hot = d1_first_q ? dr_tag_hit_way_i : d1_way_q;
  assign d1_way = way_index(d1_way_hot);

  // the state reads take the sets from flops, which hold the entry's row while it drains
  assign dr_d1_state_set_o = d1_set_q;
  assign dr_d2_state_set_o = d2_set_q;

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
  end

  assign d1_tx = entry_tx_i[d1_entry_q];
  assign d1_owned = |(d1_way_hot & d1_set_owned);
  assign d1_dirty = |(d1_way_hot & d1_set_dirty);
  assign d1_kill = tx_abort_i || (|(d1_way_hot & d1_kill_hot));
  assign d1_busy = dr_clean_busy_i;
  assign d1_full = &entry_mask_i[d1_entry_q];

  // A transactional store never writes a dirty line whose W is clear. It asks
  // for a clean copy and comes back after the WB_ACK has made the line E, so the
  // home node keeps the value from before the transaction.
  assign d1_clean = d1_valid_q && d1_tx && d1_owned && d1_dirty && !d1_kill && !d1_busy;

  // a retried d1 only rereads the state flops of its way, so anything but E or M cancels it
  assign d1_needs_miss = d1_valid_q && d1_first_q && !d1_owned && !d1_kill && !d1_busy;
  assign d1_cancel = d1_valid_q && (d1_kill || d1_busy || d1_clean || (!d1_first_q && !d1_owned));
  assign d1_go = d1_valid_q && d1_owned && !d1_kill && !d1_busy && !(d1_tx && d1_dirty);

  assign dr_data_rd_req_o = d1_go & ~d1_full & d2_free;
  assign dr_data_rd_way_o = d1_way;
  assign dr_data_rd_row_o = d1_row[DataMacroAddrWidth-1:0];
  assign d1_to_d2 = d1_go & d2_free & (d1_full | dr_data_rd_gnt_i);

  assign dr_tag_line_o = d1_row[RowAddrWidth-1:RowSelWidth];
  assign dr_miss_valid_o = d1_needs_miss;
  assign dr_miss_o.line = d1_row[RowAddrWidth-1:RowSelWidth];
  assign dr_miss_o.upgrade = |(d1_way_hot & d1_set_shared);
  assign dr_miss_o.way = d1_way;
  assign dr_miss_o.tx = d1_tx;

  assign dr_clean_valid_o = d1_clean;
  assign dr_clean_line_o = d1_row[RowAddrWidth-1:RowSelWidth];
  assign dr_clean_way_o = d1_way;

  // An entry turned away for a clean copy or by a full miss unit rests before its
  // next pass. Younger entries bound to installed fills must get the drain meanwhile,
  // because COMP_ACK waits for them and the MSHRs are freed only after COMP_ACK.
  assign d1_release_o = d1_cancel | d1_needs_miss;
  assign d1_release_entry_o = d1_entry_q;
  assign d1_release_wait_o = d1_needs_miss & dr_miss_ready_i;
  assign d1_release_mshr_o = dr_miss_id_i;
  assign d1_release_rest_o = d1_valid_q && !d1_kill &&
                             (d1_busy || d1_clean || (d1_needs_miss && !dr_miss_ready_i));
  assign d1_free = ~d1_valid_q | d1_to_d2 | d1_release_o;

  assign dr_d1_valid_o = d1_valid_q;
  assign dr_d1_line_o = d1_row[RowAddrWidth-1:RowSelWidth];
  assign dr_d1_tx_o = d1_valid_q & d1_tx;

  // d2: recheck, merge and write
  logic [RowAddrWidth-1:0] d2_row;
  logic [SetWidth-1:0] d2_set;
  adl_mesi_e d2_mesi;
  logic d2_w;
  logic d2_tx;
  logic d2_kill;
  logic d2_written;
  row_bytes_t d2_entry_bytes;
  row_bytes_t d2_read_bytes;
  row_bytes_t d2_merged;

  assign d2_row = entry_row_i[d2_entry_q];
  assign d2_set = d2_row[RowSelWidth+:SetWidth];
  assign d2_mesi = dr_d2_state_i[d2_way_q].mesi;
  assign d2_w = dr_d2_state_i[d2_way_q].w;
  assign d2_tx = entry_tx_i[d2_entry_q];
  assign d2_kill = tx_abort_i || !(d2_mesi inside {MesiE, MesiM}) ||
      (d2_tx && d2_mesi == MesiM && !d2_w) ||
      (snp_s2_valid_i && snp_s2_set_i == d2_set && snp_s2_way_i == d2_way_q) ||
      (victim_inval_valid_i && victim_inval_set_i == d2_set && victim_inval_way_i == d2_way_q);

  assign d2_entry_bytes = entry_data_i[d2_entry_q];
  assign d2_read_bytes = dr_data_rdata_i;

  // the read row is valid only in the first d2 cycle, so the merge is kept for retries
  always_comb begin
    for (int b = 0; b < RowBytes; b++) begin
      d2_merged[b] = entry_mask_i[d2_entry_q][b] ? d2_entry_bytes[b] : d2_read_bytes[b];
    end
  end

  assign dr_data_wr_req_o = d2_valid_q & ~d2_kill;
  assign dr_data_wr_way_o = d2_way_q;
  assign dr_data_wr_row_o = d2_row[DataMacroAddrWidth-1:0];
  assign dr_data_wdata_o = d2_first_q ? d2_merged : d2_row_q;
  assign d2_written = dr_data_wr_req_o & dr_data_wr_gnt_i;

  assign dr_write_valid_o = d2_written;
  assign dr_write_set_o = d2_set;
  assign dr_write_way_o = d2_way_q;
  assign dr_write_tx_o = d2_tx;

  assign d2_release_o = d2_valid_q & (d2_written | d2_kill);
  assign d2_release_entry_o = d2_entry_q;
  assign d2_release_done_o = d2_written;
  assign d2_free = ~d2_valid_q | d2_written | d2_kill;

  assign dr_d2_valid_o = d2_written;
  assign dr_d2_line_o = d2_row[RowAddrWidth-1:RowSelWidth];
  assign dr_d2_tx_o = d2_written & d2_tx;

  // urgency from flops only, because adl_data uses it in the same cycle as the requests
  assign dr_data_urgent_o = (d1_valid_q && d1_lost_q == LostLimit) ||
      (d2_valid_q && d2_lost_q == LostLimit);
  assign dr_data_pressure_o = occupied_high_i && (d1_valid_q || d2_valid_q);

  assign busy_o = d0_valid_q | d1_valid_q | d2_valid_q;

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d0_valid_q <= 1'b0;
      d0_entry_q <= '0;
      d1_valid_q <= 1'b0;
      d1_first_q <= 1'b0;
      d1_entry_q <= '0;
      d1_way_q   <= '0;
      d1_set_q   <= '0;
      d1_lost_q  <= '0;
      d2_valid_q <= 1'b0;
      d2_first_q <= 1'b0;
      d2_entry_q <= '0;
      d2_way_q   <= '0;
      d2_set_q   <= '0;
      d2_lost_q  <= '0;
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
        d1_set_q   <= dr_tag_set_o;
        d1_lost_q  <= '0;
      end else if (d1_free) begin
        d1_valid_q <= 1'b0;
      end else begin
        d1_first_q <= 1'b0;
        d1_way_q   <= d1_way_hot;
        if (dr_data_rd_req_o && !dr_data_rd_gnt_i && d1_lost_q != LostLimit) begin
          d1_lost_q <= d1_lost_q + LostWidth'(1);
        end
      end

      if (d1_to_d2) begin
        d2_valid_q <= 1'b1;
        d2_first_q <= 1'b1;
        d2_entry_q <= d1_entry_q;
        d2_way_q   <= d1_way;
        d2_set_q   <= d1_set_q;
        d2_lost_q  <= '0;
      end else if (d2_free) begin
        d2_valid_q <= 1'b0;
      end else begin
        d2_first_q <= 1'b0;
        if (d2_lost_q != LostLimit) begin
          d2_lost_q <= d2_lost_q + LostWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d2_valid_q) begin
      d2_row_q <= dr_data_wdata_o;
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

  a_d0_d2_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d0_valid_q && d2_valid_q |-> d0_entry_q != d2_entry_q)
  else $error("one entry in d0 and d2");

  a_d1_d2_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d1_valid_q && d2_valid_q |-> d1_entry_q != d2_entry_q)
  else $error("one entry in d1 and d2");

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

  a_d1_set_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q |-> d1_set_q == d1_set)
  else $error("d1 set flop does not match the entry's row");

  a_d2_set_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d2_valid_q |-> d2_set_q == d2_set)
  else $error("d2 set flop does not match the entry's row");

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

  a_d2_needs_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_to_d2 && !d1_full |-> dr_data_rd_gnt_i)
  else $error("d1 moved to d2 without its row read");

  a_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_write_valid_o |->
                   dr_d2_state_i[dr_write_way_o].mesi inside {MesiE, MesiM})
  else $error("drain wrote a line that is not E or M");

  a_write_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_write_valid_o |-> dr_data_wr_gnt_i)
  else $error("drain write reported without a grant");

  a_no_write_on_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_abort_i |-> !dr_data_wr_req_o && !dr_data_rd_req_o && !dr_tag_req_o &&
                   !dr_miss_valid_o && !dr_clean_valid_o)
  else $error("drain request in the abort cycle");

  a_abort_empties_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_abort_i |=> !d0_valid_q && !d1_valid_q && !d2_valid_q)
  else $error("drain left in d0 to d2 after the abort");

  a_urgent_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dr_data_urgent_o, dr_data_pressure_o}
  ))
  else $error("urgent unknown");

  // clean copies
  a_clean_dirty_tx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_clean_valid_o |-> d1_tx && d1_valid_q &&
                   dr_d1_state_i[dr_clean_way_o].mesi == MesiM &&
                   !dr_d1_state_i[dr_clean_way_o].w)
  else $error("clean copy asked for a line that is not M with W clear");

  a_clean_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_clean_valid_o |-> d1_release_o && !d1_to_d2 && !dr_miss_valid_o)
  else $error("drain went on after asking for a clean copy");

  a_busy_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d1_valid_q && dr_clean_busy_i |->
                   d1_release_o && !d1_to_d2 && !dr_miss_valid_o && !dr_clean_valid_o)
  else $error("drain went on while its line has a write-back entry");

  a_tx_write_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_write_valid_o && dr_write_tx_o |->
                   dr_d2_state_i[dr_write_way_o].mesi == MesiE ||
                   dr_d2_state_i[dr_write_way_o].w)
  else $error("transactional drain wrote a dirty line with W clear");

  a_plain_write_no_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_write_valid_o && !dr_write_tx_o |->
                   !dr_d2_state_i[dr_write_way_o].w)
  else $error("plain drain wrote a line of the write set");

  a_clean_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dr_clean_valid_o, dr_d1_tx_o, dr_d2_tx_o}
  ))
  else $error("clean request or drain mark unknown");

  // urgent drains
  c_drain_urgent_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (d1_valid_q && d1_lost_q == LostLimit && dr_data_rd_req_o) ||
    (d2_valid_q && d2_lost_q == LostLimit && dr_data_wr_req_o));

  c_drain_urgent_occupancy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dr_data_pressure_o && !dr_data_urgent_o && (dr_data_rd_req_o || dr_data_wr_req_o));

  // abort with a drain in each stage
  c_abort_drain_d0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && d0_valid_q);

  c_abort_drain_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && d1_valid_q);

  c_abort_drain_d2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && d2_valid_q);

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
    dr_write_valid_o && dr_write_tx_o && dr_d2_state_i[d2_way_q].mesi == MesiE);

  c_drain_tx_write_modified :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dr_write_valid_o && dr_write_tx_o && dr_d2_state_i[d2_way_q].mesi == MesiM);

  c_drain_tx_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_miss_valid_o && dr_miss_o.tx);

  // snoop in s2 on the drained line
  c_snoop_s2_drain_d1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    d1_valid_q && snp_s2_valid_i && snp_s2_set_i == d1_set && d1_way_hot[snp_s2_way_i]);

  c_snoop_s2_drain_d2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    d2_valid_q && snp_s2_valid_i && snp_s2_set_i == d2_set && snp_s2_way_i == d2_way_q);

endmodule
