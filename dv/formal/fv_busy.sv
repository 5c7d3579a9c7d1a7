module fv_busy
  import adl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ld_req_valid_i,
    input adl_load_req_t ld_req_i,
    input logic st_req_valid_i,
    input adl_store_req_t st_req_i,
    input adl_line_state_t [NumSets-1:0][NumWays-1:0] line_state_i,
    input logic ld_tag_gnt_i,
    input logic [      NumWays-1:0] ld_tag_hit_way_i,
    input logic snp_tag_req_i,
    input logic fill_tag_wr_req_i,
    input logic fill_tag_rd_req_i,
    input logic [      NumWays-1:0] dr_tag_hit_way_i,
    input logic [      NumWays-1:0] snp_resv_ways_i,
    input logic [      NumWays-1:0] fill_resv_ways_i,
    input logic [           RowBits-1:0] ld_data_rdata_i,
    input logic [1:0][      RowBits-1:0] dr_data_rdata_i,
    input logic ld_miss_room1_i,
    input logic ld_miss_room2_i,
    input logic dr_miss_ready_i,
    input logic            [        $clog2(AdlBaseCfg.MshrEntries)-1:0] dr_miss_id_i,
    input logic fill_rsp_valid_i,
    input adl_load_rsp_t fill_rsp_i,
    input logic mshr_done_valid_i,
    input logic            [        $clog2(AdlBaseCfg.MshrEntries)-1:0] mshr_done_id_i,
    input logic mshr_done_error_i,
    input logic snp_s2_valid_i,
    input logic [     SetWidth-1:0] snp_s2_set_i,
    input logic [     WayWidth-1:0] snp_s2_way_i,
    input logic snp_s2_inval_i,
    input logic victim_inval_valid_i,
    input logic [SetWidth-1:0] victim_inval_set_i,
    input logic [WayWidth-1:0] victim_inval_way_i,
    input logic fill_inst_valid_i,
    input logic [SetWidth-1:0] fill_inst_set_i,
    input logic [WayWidth-1:0] fill_inst_way_i,
    input logic dr_clean_busy_i,
    input logic dr_clean_ready_i,
    input logic tx_active_i,
    input logic tx_aborted_i,
    input logic tx_abort_i,
    input logic drain_req_i
);
  logic ld_req_ready_o;
  logic ld_rsp_valid_o;
  adl_load_rsp_t ld_rsp_o;
  logic st_req_ready_o;
  logic ld_tag_req_o;
  logic [     SetWidth-1:0] ld_tag_set_o;
  logic [LineAddrWidth-1:0] ld_tag_line_o;
  logic ld_touch_valid_o;
  logic [     SetWidth-1:0] ld_touch_set_o;
  logic [     WayWidth-1:0] ld_touch_way_o;
  logic ld_touch_tx_o;
  logic dr_tag_req_o;
  logic [     SetWidth-1:0] dr_tag_set_o;
  logic [LineAddrWidth-1:0] dr_tag_line_o;
  logic [1:0] dr_write_valid_o;
  logic [1:0][  SetWidth-1:0] dr_write_set_o;
  logic [1:0][  WayWidth-1:0] dr_write_way_o;
  logic [1:0] dr_write_tx_o;
  logic ld_data_req_o;
  logic [          WayWidth-1:0] ld_data_way_o;
  logic [DataMacroAddrWidth-1:0] ld_data_row_o;
  logic [1:0] dr_data_rd_req_o;
  logic [1:0][        WayWidth-1:0] dr_data_rd_way_o;
  logic [1:0][DataMacroAddrWidth-1:0] dr_data_rd_row_o;
  logic [1:0] dr_data_rd_urgent_o;
  logic [1:0] dr_data_wr_urgent_o;
  logic dr_data_pressure_o;
  logic ld_data_urgent_o;
  logic dr_clean_valid_o;
  logic [LineAddrWidth-1:0] dr_clean_line_o;
  logic [     WayWidth-1:0] dr_clean_way_o;
  logic dr_d1_tx_o;
  logic [3:0] dr_q_tx_o;
  logic [1:0] dr_data_wr_req_o;
  logic [1:0][        WayWidth-1:0] dr_data_wr_way_o;
  logic [1:0][DataMacroAddrWidth-1:0] dr_data_wr_row_o;
  logic [1:0][         RowBits-1:0] dr_data_wdata_o;
  logic ld_miss_valid_o;
  adl_load_miss_t ld_miss_o;
  logic dr_miss_valid_o;
  adl_drain_miss_t dr_miss_o;
  logic fill_rsp_ready_o;
  logic            [AdlBaseCfg.MshrEntries-1:0] sb_mshr_wait_o;
  logic dr_d1_valid_o;
  logic [LineAddrWidth-1:0] dr_d1_line_o;
  logic [3:0] dr_q_valid_o;
  logic [3:0][LineAddrWidth-1:0] dr_q_line_o;
  logic ld_c1_tx_valid_o;
  logic [LineAddrWidth-1:0] ld_c1_line_o;
  logic ld_c2_tx_valid_o;
  logic [LineAddrWidth-1:0] ld_c2_line_o;
  logic sb_empty_o;
  logic tx_busy_o;
  logic ld_accept_o;
  logic st_accept_o;
  logic [$clog2(AdlBaseCfg.StoreBufferEntries + 1)-1:0] store_drops_o;

  // set-indexed reads of adl_tag
  logic            [SetWidth-1:0] ld_state_set_o;
  adl_line_state_t [ NumWays-1:0] ld_state_i;
  logic            [SetWidth-1:0] dr_d1_state_set_o;
  adl_line_state_t [ NumWays-1:0] dr_d1_state_i;

  assign ld_state_i    = line_state_i[ld_state_set_o];
  assign dr_d1_state_i = line_state_i[dr_d1_state_set_o];

  adl_pipe u_dut (.*);

  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  fv_assume u_reset_first (.cond_i(!first_q || !rst_ni));

  logic d0, d1, dq;
  logic [2:0] e0, e1;
  logic [7:0] queued;
  logic [7:0] draining;
  assign d0 = u_dut.u_drain.d0_valid_q;
  assign d1 = u_dut.u_drain.d1_valid_q;
  assign dq = u_dut.u_drain.queue_busy;
  assign e0 = u_dut.u_drain.d0_entry_q;
  assign e1 = u_dut.u_drain.d1_entry_q;
  assign queued = u_dut.queue_held;
  always_comb begin
    for (int e = 0; e < 8; e++) draining[e] = u_dut.u_sbuf.state_q[e] == 3'd3;
  end

  // every drain stage and queue slot holds its own entry, and that entry is in EntryDrain (3)
  fv_assert p_d0_entry (.rst_ni(rst_ni), .cond_i(!d0 || draining[e0]));
  fv_assert p_d1_entry (.rst_ni(rst_ni), .cond_i(!d1 || draining[e1]));
  fv_assert p_queued_entries (.rst_ni(rst_ni), .cond_i((queued & ~draining) == '0));
  fv_assert p_queue_busy (.rst_ni(rst_ni), .cond_i(dq == (queued != '0)));
  fv_assert p_d0_d1 (.rst_ni(rst_ni), .cond_i(!(d0 && d1) || e0 != e1));
  logic slots_distinct;
  always_comb begin
    slots_distinct = 1'b1;
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        if (a != b && u_dut.u_drain.u_queue.valid_q[a] && u_dut.u_drain.u_queue.valid_q[b] &&
            u_dut.u_drain.u_queue.entry_q[a] == u_dut.u_drain.u_queue.entry_q[b]) begin
          slots_distinct = 1'b0;
        end
      end
    end
  end
  fv_assert p_slots_distinct (.rst_ni(rst_ni), .cond_i(slots_distinct));
  fv_assert p_d0_queued (.rst_ni(rst_ni), .cond_i(!d0 || !queued[e0]));
  fv_assert p_d1_queued (.rst_ni(rst_ni), .cond_i(!d1 || !queued[e1]));

  // the original and the m25 expression of busy give the same sb_empty_o
  fv_assert p_busy_not_empty (.rst_ni(rst_ni), .cond_i(!(d0 || d1 || dq) || !u_dut.sb_empty));
  fv_assert p_m25_same (.rst_ni(rst_ni),
      .cond_i(sb_empty_o == (u_dut.sb_empty & ~((d0 & d1) | dq))));

  // allocation order of the valid entries is a strict total order
  logic [7:0] v;
  logic order_ok;
  assign v = u_dut.u_sbuf.valid;
  always_comb begin
    order_ok = 1'b1;
    for (int a = 0; a < 8; a++) begin
      if (u_dut.u_sbuf.older_q[a][a]) order_ok = 1'b0;
      for (int b = 0; b < 8; b++) begin
        if (a != b && v[a] && v[b] &&
            u_dut.u_sbuf.older_q[a][b] == u_dut.u_sbuf.older_q[b][a]) order_ok = 1'b0;
        for (int c = 0; c < 8; c++) begin
          if (v[a] && v[b] && v[c] && u_dut.u_sbuf.older_q[a][b] &&
              u_dut.u_sbuf.older_q[b][c] && !u_dut.u_sbuf.older_q[a][c]) order_ok = 1'b0;
        end
      end
    end
  end
  fv_assert p_order (.rst_ni(rst_ni), .cond_i(order_ok));

  // reachability of the states the proof is about
  logic drained_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) drained_q <= 1'b0;
    else if (u_dut.queue_free != '0) drained_q <= 1'b1;
  end
  fv_cover c_all_stages (.rst_ni(rst_ni), .cond_i(d0 && d1 && dq));
  fv_cover c_empty_after_drain (.rst_ni(rst_ni), .cond_i(drained_q && sb_empty_o));
  fv_cover c_d1_only (.rst_ni(rst_ni), .cond_i(d1 && !d0 && !dq));
endmodule
