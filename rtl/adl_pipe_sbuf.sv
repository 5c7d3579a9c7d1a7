module adl_pipe_sbuf
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type store_req_t = adl_store_req_t,
    localparam int unsigned Entries = Cfg.StoreBufferEntries,
    localparam int unsigned EntryIdWidth = $clog2(Cfg.StoreBufferEntries),
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned RowAddrWidth = DwAddrWidth - 1,
    localparam int unsigned StoreDropW = $clog2(Cfg.StoreBufferEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // core stores
    input  logic       st_req_valid_i,
    output logic       st_req_ready_o,
    input  store_req_t st_req_i,
    output logic       st_accept_o,

    // transaction control
    input logic tx_active_i,
    input logic tx_aborted_i,
    input logic tx_abort_i,
    input logic drain_req_i,

    // forwarding search, result in the next cycle
    input  logic                   search_valid_i,
    input  logic [DwAddrWidth-1:0] search_addr_i,
    output logic [    DwBytes-1:0] search_mask_o,
    output logic [     DwBits-1:0] search_data_o,

    // entry writes and frees seen by waiting loads
    output logic                    write_valid_o,
    output logic [     Entries-1:0] write_entry_o,
    output logic [RowAddrWidth-1:0] write_row_o,
    input  logic [     Entries-1:0] drain_block_i,

    // drain pick
    input  logic                    pick_ready_i,
    output logic                    pick_valid_o,
    output logic [EntryIdWidth-1:0] pick_entry_o,

    // entry contents
    output logic [Entries-1:0][RowAddrWidth-1:0] entry_row_o,
    output logic [Entries-1:0][    RowBytes-1:0] entry_mask_o,
    output logic [Entries-1:0][     RowBits-1:0] entry_data_o,
    output logic [Entries-1:0]                   entry_tx_o,

    // drain results
    input logic                    d1_release_i,
    input logic [EntryIdWidth-1:0] d1_release_entry_i,
    input logic                    d1_release_wait_i,
    input logic [     MshrIdW-1:0] d1_release_mshr_i,
    input logic                    d1_release_rest_i,
    input logic [     Entries-1:0] queue_free_i,
    input logic [     Entries-1:0] queue_retry_i,
    input logic [     Entries-1:0] queue_held_i,

    // miss completion
    input  logic                       mshr_done_valid_i,
    input  logic [        MshrIdW-1:0] mshr_done_id_i,
    input  logic                       mshr_done_error_i,
    output logic [Cfg.MshrEntries-1:0] mshr_wait_o,
    output logic [     StoreDropW-1:0] drop_count_o,

    // status
    output logic pressure_o,
    output logic empty_o,
    output logic tx_busy_o
);

  localparam int unsigned AgeWidth = 3;
  localparam int unsigned CountWidth = EntryIdWidth + 1;
  localparam logic [AgeWidth-1:0] AgeLimit = '1;
  localparam logic [AgeWidth-1:0] RestCycles = '1;
  localparam int unsigned CloseOccupancy = 4;
  localparam int unsigned PressureCount = 6;

  typedef enum logic [2:0] {
    EntryFree   = 3'd0,
    EntryOpen   = 3'd1,
    EntryClosed = 3'd2,
    EntryDrain  = 3'd3,
    EntryWait   = 3'd4
  } entry_state_e;

  typedef logic [RowBytes-1:0][7:0] row_bytes_t;

  entry_state_e [Entries-1:0] state_q, state_d;
  logic [Entries-1:0][RowAddrWidth-1:0] row_q;
  logic [Entries-1:0][RowBytes-1:0] mask_q;
  row_bytes_t [Entries-1:0] data_q;
  logic [Entries-1:0] tx_q;
  logic [Entries-1:0][AgeWidth-1:0] age_q;
  logic [Entries-1:0][AgeWidth-1:0] rest_q;
  logic [Entries-1:0][MshrIdW-1:0] mshr_q;
  logic [Entries-1:0] bound_q;
  logic [Entries-1:0][Entries-1:0] wait_for_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic st_ready_q;
  logic pressure_q;
  logic [Entries-1:0] search_match_q;
  logic search_half_q;

  logic [Entries-1:0] valid;
  logic [CountWidth-1:0] occupied;
  logic [CountWidth-1:0] lookup_count;
  logic close_all;

  // store decode
  logic st_accept;
  logic st_write;
  logic [RowAddrWidth-1:0] st_row;
  logic [RowBytes-1:0] st_mask;
  row_bytes_t st_data;

  assign st_accept = st_req_valid_i & st_req_ready_o;
  assign st_write = st_accept & ~tx_aborted_i & ~tx_abort_i & (|st_req_i.be);
  assign st_row = st_req_i.addr[DwAddrWidth-1:1];
  assign st_mask = st_req_i.addr[0] ? {st_req_i.be, {DwBytes{1'b0}}} :
      {{DwBytes{1'b0}}, st_req_i.be};
  assign st_data = {2{st_req_i.data}};

  // merge target or free entry
  logic [Entries-1:0] row_hit;
  logic [Entries-1:0] merge_sel;
  logic [Entries-1:0] alloc_sel;
  logic [Entries-1:0] write_sel;

  // entries still waiting for their lookup, neither queued nor bound to an mshr
  always_comb begin
    lookup_count = '0;
    for (int i = 0; i < Entries; i++) begin
      lookup_count = lookup_count + CountWidth'(valid[i] && state_q[i] != EntryWait &&
                                                !queue_held_i[i]);
    end
  end

  always_comb begin
    occupied = '0;
    for (int i = 0; i < Entries; i++) begin
      valid[i] = state_q[i] != EntryFree;
      row_hit[i] = valid[i] && row_q[i] == st_row;
      merge_sel[i] = st_write && state_q[i] == EntryOpen && row_q[i] == st_row;
      occupied = occupied + CountWidth'(valid[i]);
    end
  end

  // The lowest free entry is found from flops, so a store that does not
  // merge only gates it and the late address compare is the last step.
  logic [Entries-1:0] first_free;
  logic alloc_any;

  always_comb begin
    first_free = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        first_free = '0;
        first_free[i] = 1'b1;
      end
    end
  end

  assign alloc_any = st_write && !(|merge_sel);
  assign alloc_sel = alloc_any ? first_free : '0;

  assign write_sel = merge_sel | alloc_sel;
  assign close_all = drain_req_i || occupied >= CountWidth'(CloseOccupancy);

  // drain pick: the oldest closed entry with no older entry of its row left
  logic [Entries-1:0] eligible;
  logic [Entries-1:0] oldest;
  logic [Entries-1:0] pick_sel;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      eligible[i] = state_q[i] == EntryClosed && rest_q[i] == '0 && !(|wait_for_q[i]) &&
          !drain_block_i[i];
    end
    for (int i = 0; i < Entries; i++) begin
      oldest[i] = eligible[i];
      for (int j = 0; j < Entries; j++) begin
        if (eligible[j] && older_q[j][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pick_entry_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (oldest[i]) begin
        pick_entry_o = EntryIdWidth'(i);
      end
    end
  end

  assign pick_valid_o = (|eligible) & ~tx_abort_i;
  assign pick_sel = (pick_valid_o && pick_ready_i) ? oldest : '0;

  // entry state
  logic [Entries-1:0] d1_release_sel;
  logic [Entries-1:0] done_sel;
  logic [Entries-1:0] error_drop;
  logic [Entries-1:0] free_now;
  logic done_on_release;

  assign done_on_release = mshr_done_valid_i && d1_release_mshr_i == mshr_done_id_i;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      d1_release_sel[i] = d1_release_i && d1_release_entry_i == EntryIdWidth'(i);
      done_sel[i] = mshr_done_valid_i && mshr_q[i] == mshr_done_id_i;
      error_drop[i] = 1'b0;
      // freeing is set branch by branch, apart from the next state, which a
      // free entry takes from the late store allocation
      free_now[i] = 1'b0;
      state_d[i] = state_q[i];
      case (state_q[i])
        EntryFree: begin
          state_d[i] = EntryFree;
        end
        EntryOpen: begin
          if (close_all || age_q[i] == AgeLimit || &mask_q[i] ||
              (write_sel[i] && &(mask_q[i] | st_mask))) begin
            state_d[i] = EntryClosed;
          end
        end
        EntryClosed: begin
          if (pick_sel[i]) begin
            state_d[i] = EntryDrain;
          end
        end
        EntryDrain: begin
          if (queue_free_i[i]) begin
            state_d[i] = EntryFree;
            free_now[i] = 1'b1;
          end else if (queue_retry_i[i]) begin
            state_d[i] = EntryClosed;
          end else if (d1_release_sel[i]) begin
            // a miss handed over in the cycle its MSHR completes is already done
            if (!d1_release_wait_i) begin
              state_d[i] = EntryClosed;
            end else if (done_on_release) begin
              state_d[i] = mshr_done_error_i ? EntryFree : EntryClosed;
              error_drop[i] = mshr_done_error_i;
              free_now[i] = mshr_done_error_i;
            end else begin
              state_d[i] = EntryWait;
            end
          end
        end
        EntryWait: begin
          if (done_sel[i]) begin
            state_d[i] = mshr_done_error_i ? EntryFree : EntryClosed;
            error_drop[i] = mshr_done_error_i;
            free_now[i] = mshr_done_error_i;
          end
        end
        default: begin
          state_d[i] = EntryFree;
          free_now[i] = 1'b1;
        end
      endcase
      if (tx_abort_i) begin
        state_d[i] = EntryFree;
        free_now[i] = valid[i];
      end
      // a store is never written in the abort cycle, so the allocation is applied last
      if (alloc_sel[i]) begin
        state_d[i] = EntryOpen;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: EntryFree};
      row_q <= '0;
      mask_q <= '0;
      tx_q <= '0;
      age_q <= '0;
      rest_q <= '0;
      mshr_q <= '0;
      bound_q <= '0;
      wait_for_q <= '0;
      older_q <= '0;
      st_ready_q <= 1'b0;
      pressure_q <= 1'b0;
    end else begin
      state_q <= state_d;
      for (int i = 0; i < Entries; i++) begin
        if (alloc_sel[i]) begin
          row_q[i] <= st_row;
          mask_q[i] <= st_mask;
          tx_q[i] <= tx_active_i;
          age_q[i] <= '0;
          wait_for_q[i] <= row_hit & ~free_now;
        end else begin
          if (merge_sel[i]) begin
            mask_q[i] <= mask_q[i] | st_mask;
            tx_q[i]   <= tx_q[i] | tx_active_i;
          end
          if (state_q[i] == EntryOpen && age_q[i] != AgeLimit) begin
            age_q[i] <= age_q[i] + AgeWidth'(1);
          end
          wait_for_q[i] <= wait_for_q[i] & ~free_now;
        end
        if (d1_release_sel[i] && d1_release_rest_i) begin
          rest_q[i] <= RestCycles;
        end else if (alloc_sel[i]) begin
          rest_q[i] <= '0;
        end else if (rest_q[i] != '0) begin
          rest_q[i] <= rest_q[i] - AgeWidth'(1);
        end
        if (d1_release_sel[i] && d1_release_wait_i) begin
          mshr_q[i] <= d1_release_mshr_i;
        end
        // a d1 pass without an accepted miss unbinds the entry, so a binding left over
        // from an S grant never holds the COMP_ACK of a reused id
        if (free_now[i] || (d1_release_sel[i] && !d1_release_wait_i)) begin
          bound_q[i] <= 1'b0;
        end else if (d1_release_sel[i] && d1_release_wait_i) begin
          bound_q[i] <= 1'b1;
        end
        for (int j = 0; j < Entries; j++) begin
          if (alloc_sel[j]) begin
            older_q[i][j] <= valid[i];
          end else if (alloc_sel[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
      pressure_q <= lookup_count >= CountWidth'(PressureCount);
      st_ready_q <= 1'b0;
      for (int i = 0; i < Entries; i++) begin
        if (free_now[i] || (state_q[i] == EntryFree && !alloc_sel[i])) begin
          st_ready_q <= 1'b1;
        end
      end
    end
  end

  // store data has no reset, its mask qualifies it
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      for (int b = 0; b < RowBytes; b++) begin
        if (write_sel[i] && st_mask[b]) begin
          data_q[i][b] <= st_data[b];
        end
      end
    end
  end

  // forwarding search
  // Row matches are taken in the accept cycle from the entries as they will
  // stand after this cycle's store, so the search cycle starts from flops.
  logic [RowAddrWidth-1:0] search_row;
  logic [Entries-1:0] search_match_d;

  assign search_row = search_addr_i[DwAddrWidth-1:1];

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      search_match_d[i] = alloc_sel[i] ? st_row == search_row : row_q[i] == search_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_match_q <= '0;
      search_half_q  <= 1'b0;
    end else if (search_valid_i) begin
      search_match_q <= search_match_d;
      search_half_q  <= search_addr_i[0];
    end
  end

  // youngest entry holding each byte of the doubleword
  logic [Entries-1:0][DwBytes-1:0] half_mask;
  logic [Entries-1:0][DwBytes-1:0][7:0] half_data;
  logic [DwBytes-1:0][Entries-1:0] candidate;
  logic [DwBytes-1:0][Entries-1:0] winner;
  logic [DwBytes-1:0][7:0] search_bytes;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      for (int b = 0; b < DwBytes; b++) begin
        half_mask[i][b] = mask_q[i][search_half_q?b+DwBytes : b];
        half_data[i][b] = data_q[i][search_half_q?b+DwBytes : b];
      end
    end
    for (int b = 0; b < DwBytes; b++) begin
      for (int i = 0; i < Entries; i++) begin
        candidate[b][i] = search_match_q[i] & valid[i] & half_mask[i][b];
      end
      search_bytes[b] = '0;
      for (int i = 0; i < Entries; i++) begin
        winner[b][i] = candidate[b][i] & ~(|(candidate[b] & older_q[i]));
        search_bytes[b] = search_bytes[b] | ({8{winner[b][i]}} & half_data[i][b]);
      end
      search_mask_o[b] = |candidate[b];
    end
  end

  assign search_data_o = search_bytes;

  // stores bound to each mshr, kept until the row is written or the entry is dropped
  always_comb begin
    mshr_wait_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (bound_q[i]) begin
        mshr_wait_o[mshr_q[i]] = 1'b1;
      end
    end
  end

  // entries dropped by a fill error, counted from a flop
  // an entry that the error drops in the cycle of an abort is counted, because it was still
  // bound to the MSHR
  logic [StoreDropW-1:0] drop_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else begin
      drop_count_q <= StoreDropW'($countones(error_drop));
    end
  end

  // outputs
  assign st_req_ready_o = st_ready_q;
  assign st_accept_o = st_accept;
  assign write_valid_o = st_write;
  assign write_entry_o = write_sel;
  assign write_row_o = st_row;
  assign entry_row_o = row_q;
  assign entry_mask_o = mask_q;
  assign entry_tx_o = tx_q;
  assign pressure_o = pressure_q;
  assign drop_count_o = drop_count_q;
  assign empty_o = ~(|valid);
  assign tx_busy_o = |(valid & tx_q);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_data_o[i] = data_q[i];
    end
  end

  // assertions
  logic open_row_clash;
  logic pick_order_broken;
  logic [Entries-1:0] waiting;
  logic [Entries-1:0] draining;
  logic [Entries-1:0] free_next;

  always_comb begin
    open_row_clash = 1'b0;
    pick_order_broken = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      waiting[i] = state_q[i] == EntryWait;
      draining[i] = state_q[i] == EntryDrain;
      free_next[i] = state_d[i] == EntryFree;
      for (int j = 0; j < Entries; j++) begin
        if (i != j && state_q[i] == EntryOpen && state_q[j] == EntryOpen && row_q[i] == row_q[j])
        begin
          open_row_clash = 1'b1;
        end
        if (pick_sel[i] && valid[j] && older_q[j][i] && row_q[j] == row_q[i]) begin
          pick_order_broken = 1'b1;
        end
      end
    end
  end

  a_store_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_accept |-> !(&valid))
  else $error("store accepted with no free entry");

  a_one_open_entry_per_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_row_clash)
  else $error("two open entries hold one row");

  a_merge_target_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(merge_sel))
  else $error("store merges into two entries");

  a_alloc_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc_sel))
  else $error("store allocates two entries");

  a_merge_same_tx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |merge_sel |-> (|(merge_sel & tx_q)) == tx_active_i)
  else $error("plain and transactional stores merged into one entry");

  a_pick_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_valid_o |-> state_q[pick_entry_o] == EntryClosed)
  else $error("drain picked an entry that is not closed");

  a_pick_in_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pick_order_broken)
  else $error("drain picked an entry ahead of an older entry of its row");

  a_pick_not_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_valid_o |-> !drain_block_i[pick_entry_o])
  else $error("drain picked an entry blocked by a waiting load");

  a_d1_release_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d1_release_i |-> state_q[d1_release_entry_i] == EntryDrain)
  else $error("d1 released an entry that is not draining");

  a_queue_release_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((queue_free_i | queue_retry_i | queue_held_i) & ~draining) == '0)
  else $error("queue holds or released an entry that is not draining");

  a_queue_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_free_i & queue_retry_i) == '0)
  else $error("queue freed and retried one entry");

  a_releases_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d1_release_i |-> !queue_held_i[d1_release_entry_i])
  else $error("d1 released a queued entry");

  a_free_next_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (free_now | (~valid & ~alloc_sel)) == free_next)
  else $error("free entries after this cycle differ from the next state");

  a_bound_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bound_q & ~valid) == '0)
  else $error("free entry bound to an mshr");

  a_waiting_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting & ~bound_q) == '0)
  else $error("entry waits for an mshr it is not bound to");

  a_pick_rested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_o |-> rest_q[pick_entry_o] == '0)
  else $error("drain picked an entry that is resting");

  a_abort_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i |=> empty_o)
  else $error("entries left after the abort");

  // the abort frees every entry, which is right only because BEGIN waits for an empty buffer
  a_abort_frees_tx_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i |-> (valid & ~tx_q) == '0)
  else $error("abort frees a plain store");

  a_aborted_store_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_aborted_i || tx_abort_i |-> !write_valid_o)
  else $error("store written while the transaction is aborted");

  a_error_drops_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (error_drop & ~waiting & ~(d1_release_sel & {Entries{done_on_release}})) == '0)
  else $error("fill error dropped an entry that did not wait for its MSHR");

  a_error_drops_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_done_valid_i && mshr_done_error_i |->
                   (waiting & done_sel & ~error_drop) == '0)
  else $error("entry left waiting on an errored MSHR");

  a_error_drops_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |error_drop |=> ($past(error_drop) & valid) == '0)
  else $error("entry dropped by a fill error still held");

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(st_req_ready_o))
  else $error("store ready unknown");

  a_store_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_accept |-> !$isunknown(
      {st_req_i.addr, st_req_i.be}
  ))
  else $error("accepted store has unknown address or byte enables");

  // occupancy
  c_sb_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &valid);

  c_sb_pressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pressure_o);

  // transactions
  c_sb_tx_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) st_write && tx_active_i);

  c_sb_store_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) st_accept && tx_aborted_i);

  c_sb_abort_with_entries :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_abort_i && !empty_o);

  // entry 0 is the usual first allocation
  c_sb_rest_picked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rest_q[0] == AgeWidth'(1) ##1 pick_sel[0]);

  // A store never merges into a draining entry. Its row is seen only when d1 or
  // d2 releases the entry, so the refusal is covered in those cycles.
  c_sb_no_merge_draining :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    st_write && !(|merge_sel) &&
    ((d1_release_i && row_q[d1_release_entry_i] == st_row) ||
     (|(queue_retry_i & row_hit))));

endmodule
