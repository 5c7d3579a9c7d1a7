module adl_miss_wb
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    localparam int unsigned WbNum = Cfg.WriteBackEntries,
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // allocation and victim rows from the fill engine
    output logic                     free_avail_o,
    output logic [        WbIdW-1:0] alloc_idx_o,
    input  logic                     alloc_valid_i,
    input  logic [LineAddrWidth-1:0] alloc_line_i,
    input  logic                     alloc_clean_i,
    input  logic                     row_valid_i,
    input  logic [        WbIdW-1:0] row_idx_i,
    input  logic [  RowSelWidth-1:0] row_sel_i,
    input  logic [      RowBits-1:0] row_data_i,

    // clean copies asked for by the drain pipe
    input  logic                                   victim_wants_i,
    input  logic                                   copy_block_i,
    input  logic                                   dr_clean_valid_i,
    input  logic [LineAddrWidth-1:0]               dr_clean_line_i,
    input  logic [     WayWidth-1:0]               dr_clean_way_i,
    output logic                                   dr_clean_ready_o,
    output logic                                   copy_take_o,
    output logic [        WbIdW-1:0]               copy_idx_o,
    input  logic                                   dr_d1_valid_i,
    input  logic [LineAddrWidth-1:0]               dr_d1_line_i,
    output logic                                   dr_clean_busy_o,
    output logic                                   copy_rd_req_o,
    output logic [        WbIdW-1:0]               copy_rd_idx_o,
    output logic [     SetWidth-1:0]               copy_rd_set_o,
    output logic [     WayWidth-1:0]               copy_rd_way_o,
    output logic [        WbNum-1:0]               copy_pending_o,
    output logic [        WbNum-1:0][WayWidth-1:0] copy_way_o,
    output logic                                   clean_ack_valid_o,
    output logic [     SetWidth-1:0]               clean_ack_set_o,
    output logic [     WayWidth-1:0]               clean_ack_way_o,
    input  logic                                   tx_abort_i,

    // fabric progress
    input logic             req_sent_valid_i,
    input logic [WbIdW-1:0] req_sent_idx_i,
    input logic             dat_sent_valid_i,
    input logic [WbIdW-1:0] dat_sent_idx_i,
    input logic             ack_valid_i,
    input logic [WbIdW-1:0] ack_id_i,

    // entry state
    output logic [WbNum-1:0]                    unacked_o,
    output logic [WbNum-1:0]                    gone_o,
    output logic [WbNum-1:0][LineAddrWidth-1:0] line_o,
    output logic [WbNum-1:0]                    clean_o,
    output logic [WbNum-1:0]                    req_pending_o,
    output logic [WbNum-1:0]                    dat_ready_o,
    output logic [WbNum-1:0][     LineBits-1:0] data_o,

    // snoop unit
    input  logic [LineAddrWidth-1:0] snp_miss_line_i,
    output logic                     snp_wb_hit_o,
    output logic [        WbIdW-1:0] snp_wb_id_o,
    input  logic [        WbIdW-1:0] snp_wb_rd_id_i,
    output logic [     LineBits-1:0] snp_wb_rd_data_o,
    output logic                     snp_wb_rd_ready_o,
    input  logic [        WbNum-1:0] snp_wb_hold_i
);

  function automatic logic [WbIdW-1:0] lowest_wb(input logic [WbNum-1:0] vec);
    lowest_wb = '0;
    for (int i = WbNum - 1; i >= 0; i--) begin
      if (vec[i]) lowest_wb = WbIdW'(i);
    end
  endfunction

  // Line compares against a late input are split into byte chunks whose results are kept,
  // because synthesis otherwise reduces the 38 bit compare through a chain of wide gates.
  localparam int unsigned LineChunks = (LineAddrWidth + 7) / 8;

  function automatic logic [LineChunks-1:0] chunks_equal(input logic [LineAddrWidth-1:0] a,
                                                         input logic [LineAddrWidth-1:0] b);
    logic [LineChunks*8-1:0] a_wide;
    logic [LineChunks*8-1:0] b_wide;
    a_wide = (LineChunks * 8)'(a);
    b_wide = (LineChunks * 8)'(b);
    for (int c = 0; c < LineChunks; c++) begin
      chunks_equal[c] = a_wide[c*8+:8] == b_wide[c*8+:8];
    end
  endfunction

  function automatic logic [WbIdW-1:0] highest_wb(input logic [WbNum-1:0] vec);
    highest_wb = '0;
    for (int i = 0; i < WbNum; i++) begin
      if (vec[i]) highest_wb = WbIdW'(i);
    end
  endfunction

  logic [WbNum-1:0]                    valid_q;
  logic [WbNum-1:0][LineAddrWidth-1:0] line_q;
  logic [WbNum-1:0][  RowsPerLine-1:0] rows_q;
  logic [WbNum-1:0]                    req_q;
  logic [WbNum-1:0]                    dat_q;
  logic [WbNum-1:0]                    acked_q;
  logic [WbNum-1:0]                    clean_q;
  logic [WbNum-1:0]                    copy_q;
  logic [WbNum-1:0][     WayWidth-1:0] copy_way_q;
  logic [WbNum-1:0]                    copy_read_q;
  logic [WbNum-1:0][     LineBits-1:0] data_q;

  logic [WbNum-1:0]                    ack_mask;
  logic [WbNum-1:0]                    drop_mask;
  logic [WbNum-1:0]                    release_mask;
  (* keep *) logic [WbNum-1:0][LineChunks-1:0] snp_chunks;
  (* keep *) logic [WbNum-1:0][LineChunks-1:0] clean_chunks;
  (* keep *) logic [WbNum-1:0][LineChunks-1:0] d1_chunks;
  logic [WbNum-1:0]                    snp_match;
  logic [WbNum-1:0]                    clean_match;
  logic [WbNum-1:0]                    d1_match;
  logic [WbNum-1:0]                    copy_read_mask;

  // An abort drops a clean copy whose REQ has not entered the REQ register. A copy a
  // snoop still reads is kept and completes, which is harmless because it holds the
  // value from before the transaction.
  always_comb begin
    for (int k = 0; k < WbNum; k++) begin
      ack_mask[k] = ack_valid_i && (ack_id_i == WbIdW'(k));
      drop_mask[k]      = tx_abort_i && valid_q[k] && copy_q[k] && !req_q[k] &&
                          !(req_sent_valid_i && (req_sent_idx_i == WbIdW'(k))) && !snp_wb_hold_i[k];
      // an acknowledged entry stays while a snoop still has to read it
      release_mask[k] = valid_q[k] && (acked_q[k] || ack_mask[k]) && !snp_wb_hold_i[k];
      snp_chunks[k] = chunks_equal(line_q[k], snp_miss_line_i);
      clean_chunks[k] = chunks_equal(line_q[k], dr_clean_line_i);
      d1_chunks[k] = chunks_equal(line_q[k], dr_d1_line_i);
      snp_match[k] = valid_q[k] && !acked_q[k] && (&snp_chunks[k]);
      clean_match[k] = valid_q[k] && !acked_q[k] && (&clean_chunks[k]);
      d1_match[k] = valid_q[k] && !acked_q[k] && (&d1_chunks[k]);
      copy_read_mask[k] = valid_q[k] && copy_q[k] && !copy_read_q[k];
    end
  end

  // the victim engine takes the lowest free entry and a clean copy the highest, and a
  // clean copy leaves the last free entry to a dirty victim that waits for it
  logic [WbNum-1:0] free_mask;
  logic             free_multi;

  assign free_mask = ~valid_q;
  assign free_multi = |(free_mask & (free_mask - 1'b1));
  assign free_avail_o = |free_mask;
  assign alloc_idx_o = lowest_wb(free_mask);
  assign copy_idx_o = highest_wb(free_mask);

  assign dr_clean_ready_o = |free_mask && (free_multi || !victim_wants_i) && !copy_block_i &&
                            !(|clean_match);
  assign copy_take_o = dr_clean_valid_i && dr_clean_ready_o && !tx_abort_i;
  assign dr_clean_busy_o = dr_d1_valid_i && |d1_match;

  // Copy reads, one entry at a time. The entry offered stays until its last row is
  // captured, because the fill engine counts the rows it has read of it.
  logic [WbIdW-1:0] copy_rd_idx;
  logic             copy_lock_q;
  logic [WbIdW-1:0] copy_lock_idx_q;

  assign copy_rd_idx   = (copy_lock_q && copy_read_mask[copy_lock_idx_q]) ? copy_lock_idx_q :
                                                                           lowest_wb(copy_read_mask);
  assign copy_rd_req_o = |copy_read_mask;
  assign copy_rd_idx_o = copy_rd_idx;
  assign copy_rd_set_o = line_set(line_q[copy_rd_idx]);
  assign copy_rd_way_o = copy_way_q[copy_rd_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      line_q      <= '0;
      rows_q      <= '0;
      req_q       <= '0;
      dat_q       <= '0;
      acked_q     <= '0;
      clean_q     <= '0;
      copy_q      <= '0;
      copy_way_q  <= '0;
      copy_read_q <= '0;
      copy_lock_q <= 1'b0;
      copy_lock_idx_q <= '0;
    end else begin
      copy_lock_q     <= |copy_read_mask;
      copy_lock_idx_q <= copy_rd_idx;
      for (int k = 0; k < WbNum; k++) begin
        if (ack_mask[k]) begin
          acked_q[k] <= 1'b1;
        end
        if (release_mask[k] || drop_mask[k]) begin
          valid_q[k] <= 1'b0;
        end
        if (req_sent_valid_i && (req_sent_idx_i == WbIdW'(k))) begin
          req_q[k] <= 1'b1;
        end
        if (dat_sent_valid_i && (dat_sent_idx_i == WbIdW'(k))) begin
          dat_q[k] <= 1'b1;
        end
        // a read issued just before a drop lands in a free entry and is ignored
        if (row_valid_i && (row_idx_i == WbIdW'(k)) && valid_q[k]) begin
          rows_q[k][row_sel_i] <= 1'b1;
        end
        if (row_valid_i && (row_idx_i == WbIdW'(k)) && valid_q[k] && copy_q[k] &&
            (row_sel_i == RowSelWidth'(RowsPerLine - 1))) begin
          copy_read_q[k] <= 1'b1;
        end
      end
      if (alloc_valid_i) begin
        valid_q[alloc_idx_o] <= 1'b1;
        line_q[alloc_idx_o]  <= alloc_line_i;
        rows_q[alloc_idx_o]  <= '0;
        req_q[alloc_idx_o]   <= 1'b0;
        dat_q[alloc_idx_o]   <= 1'b0;
        acked_q[alloc_idx_o] <= 1'b0;
        clean_q[alloc_idx_o] <= alloc_clean_i;
        copy_q[alloc_idx_o]  <= 1'b0;
      end
      if (copy_take_o) begin
        valid_q[copy_idx_o]     <= 1'b1;
        line_q[copy_idx_o]      <= dr_clean_line_i;
        rows_q[copy_idx_o]      <= '0;
        req_q[copy_idx_o]       <= 1'b0;
        dat_q[copy_idx_o]       <= 1'b0;
        acked_q[copy_idx_o]     <= 1'b0;
        clean_q[copy_idx_o]     <= 1'b1;
        copy_q[copy_idx_o]      <= 1'b1;
        copy_way_q[copy_idx_o]  <= dr_clean_way_i;
        copy_read_q[copy_idx_o] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < WbNum; k++) begin
      for (int r = 0; r < RowsPerLine; r++) begin
        if (row_valid_i && (row_idx_i == WbIdW'(k)) && (row_sel_i == RowSelWidth'(r))) begin
          data_q[k][r*RowBits+:RowBits] <= row_data_i;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < WbNum; k++) begin
      unacked_o[k]      = valid_q[k] && !acked_q[k];
      gone_o[k]         = ack_mask[k] || drop_mask[k];
      req_pending_o[k]  = valid_q[k] && !req_q[k];
      dat_ready_o[k]    = valid_q[k] && req_q[k] && !dat_q[k] && (&rows_q[k]);
      copy_pending_o[k] = valid_q[k] && copy_q[k] && !acked_q[k];
    end
  end

  assign line_o            = line_q;
  assign clean_o           = clean_q;
  assign data_o            = data_q;
  assign copy_way_o        = copy_way_q;

  // the WB_ACK of a clean copy lets the tag unit turn the line from M to E
  assign clean_ack_valid_o = ack_valid_i && copy_q[ack_id_i];
  assign clean_ack_set_o   = line_set(line_q[ack_id_i]);
  assign clean_ack_way_o   = copy_way_q[ack_id_i];

  assign snp_wb_hit_o      = |snp_match;
  assign snp_wb_id_o       = lowest_wb(snp_match);
  assign snp_wb_rd_ready_o = valid_q[snp_wb_rd_id_i] && (&rows_q[snp_wb_rd_id_i]);

  // The snoop's read id arrives late and selects 512 bits, so it is decoded once and the
  // decode is kept, which leaves an and-or behind the select buffers.
  (* keep *) logic [WbNum-1:0] snp_rd_pick;

  always_comb begin
    snp_rd_pick = '0;
    snp_rd_pick[snp_wb_rd_id_i] = 1'b1;
    snp_wb_rd_data_o = '0;
    for (int k = 0; k < WbNum; k++) begin
      snp_wb_rd_data_o |= data_q[k] & {LineBits{snp_rd_pick[k]}};
    end
  end

  // assertions
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_valid_i || free_avail_o);

  a_alloc_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(alloc_valid_i && copy_take_o) || (alloc_idx_o != copy_idx_o));

  a_victim_wants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_valid_i || victim_wants_i);

  a_row_to_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(row_valid_i && valid_q[row_idx_i]) || !rows_q[row_idx_i][row_sel_i]);

  a_copy_read_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !copy_rd_req_o || (valid_q[copy_rd_idx] && copy_q[copy_rd_idx]));

  a_ack_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ack_valid_i ||
    (valid_q[ack_id_i] && req_q[ack_id_i] && dat_q[ack_id_i] && !acked_q[ack_id_i]));

  a_req_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !req_sent_valid_i || req_pending_o[req_sent_idx_i]);

  a_dat_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dat_sent_valid_i || dat_ready_o[dat_sent_idx_i]);

  a_snoop_match_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (snp_match & (snp_match - 1'b1)) == '0);

  a_copy_keeps_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(drop_mask & req_q)));

  a_clean_ack_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clean_ack_valid_o || (valid_q[ack_id_i] && clean_q[ack_id_i]));

  for (genvar i = 0; i < WbNum; i++) begin : gen_unique
    for (genvar j = i + 1; j < WbNum; j++) begin : gen_pair
      a_unacked_line_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(unacked_o[i] && unacked_o[j] && (line_q[i] == line_q[j])));
    end
  end

  // occupancy, snoop reads and clean copies
  c_wb_all_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &valid_q);

  c_wb_ack_snoop_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ack_valid_i && snp_wb_hold_i[ack_id_i]);

  c_copy_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) copy_take_o);

  c_copy_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |drop_mask);

  c_copy_sent_at_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tx_abort_i && |(valid_q & copy_q & req_q & ~acked_q));

  c_clean_ack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clean_ack_valid_o);

  c_clean_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_clean_busy_o);

  c_victim_wr_clean :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && alloc_clean_i);

endmodule
