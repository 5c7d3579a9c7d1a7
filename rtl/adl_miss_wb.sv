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
    input  logic                     row_valid_i,
    input  logic [        WbIdW-1:0] row_idx_i,
    input  logic [  RowSelWidth-1:0] row_sel_i,
    input  logic [      RowBits-1:0] row_data_i,

    // fabric progress
    input logic             req_sent_valid_i,
    input logic [WbIdW-1:0] req_sent_idx_i,
    input logic             dat_sent_valid_i,
    input logic [WbIdW-1:0] dat_sent_idx_i,
    input logic             ack_valid_i,
    input logic [WbIdW-1:0] ack_id_i,

    // entry state
    output logic [WbNum-1:0]                    unacked_o,
    output logic [WbNum-1:0][LineAddrWidth-1:0] line_o,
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

  logic [WbNum-1:0]                    valid_q;
  logic [WbNum-1:0][LineAddrWidth-1:0] line_q;
  logic [WbNum-1:0][  RowsPerLine-1:0] rows_q;
  logic [WbNum-1:0]                    req_q;
  logic [WbNum-1:0]                    dat_q;
  logic [WbNum-1:0]                    acked_q;
  logic [WbNum-1:0][     LineBits-1:0] data_q;

  logic [WbNum-1:0]                    ack_mask;
  logic [WbNum-1:0]                    release_mask;
  logic [WbNum-1:0]                    snp_match;

  always_comb begin
    for (int k = 0; k < WbNum; k++) begin
      ack_mask[k]     = ack_valid_i && (ack_id_i == WbIdW'(k));
      // an acknowledged entry stays while a snoop still has to read it
      release_mask[k] = valid_q[k] && (acked_q[k] || ack_mask[k]) && !snp_wb_hold_i[k];
      snp_match[k]    = valid_q[k] && !acked_q[k] && (line_q[k] == snp_miss_line_i);
    end
  end

  assign free_avail_o = !(&valid_q);
  assign alloc_idx_o  = lowest_wb(~valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      line_q  <= '0;
      rows_q  <= '0;
      req_q   <= '0;
      dat_q   <= '0;
      acked_q <= '0;
    end else begin
      for (int k = 0; k < WbNum; k++) begin
        if (ack_mask[k]) begin
          acked_q[k] <= 1'b1;
        end
        if (release_mask[k]) begin
          valid_q[k] <= 1'b0;
        end
        if (req_sent_valid_i && (req_sent_idx_i == WbIdW'(k))) begin
          req_q[k] <= 1'b1;
        end
        if (dat_sent_valid_i && (dat_sent_idx_i == WbIdW'(k))) begin
          dat_q[k] <= 1'b1;
        end
        if (row_valid_i && (row_idx_i == WbIdW'(k))) begin
          rows_q[k][row_sel_i] <= 1'b1;
        end
      end
      if (alloc_valid_i) begin
        valid_q[alloc_idx_o] <= 1'b1;
        line_q[alloc_idx_o]  <= alloc_line_i;
        rows_q[alloc_idx_o]  <= '0;
        req_q[alloc_idx_o]   <= 1'b0;
        dat_q[alloc_idx_o]   <= 1'b0;
        acked_q[alloc_idx_o] <= 1'b0;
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
      unacked_o[k]     = valid_q[k] && !acked_q[k];
      req_pending_o[k] = valid_q[k] && !req_q[k];
      dat_ready_o[k]   = valid_q[k] && req_q[k] && !dat_q[k] && (&rows_q[k]);
    end
  end

  assign line_o            = line_q;
  assign data_o            = data_q;

  assign snp_wb_hit_o      = |snp_match;
  assign snp_wb_id_o       = lowest_wb(snp_match);
  assign snp_wb_rd_data_o  = data_q[snp_wb_rd_id_i];
  assign snp_wb_rd_ready_o = valid_q[snp_wb_rd_id_i] && (&rows_q[snp_wb_rd_id_i]);

  // assertions
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_valid_i || free_avail_o);

  a_row_to_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !row_valid_i || (valid_q[row_idx_i] && !rows_q[row_idx_i][row_sel_i]));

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

  for (genvar i = 0; i < WbNum; i++) begin : gen_unique
    for (genvar j = i + 1; j < WbNum; j++) begin : gen_pair
      a_unacked_line_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(unacked_o[i] && unacked_o[j] && (line_q[i] == line_q[j])));
    end
  end

  // occupancy and snoop reads
  c_wb_all_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &valid_q);

  c_wb_ack_snoop_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ack_valid_i && snp_wb_hold_i[ack_id_i]);

endmodule
