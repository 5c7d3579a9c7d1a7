module adl_miss_wait
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type load_rsp_t = adl_load_rsp_t,
    parameter int unsigned PendEntries = 4,
    localparam int unsigned MshrNum = Cfg.MshrEntries,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned FillNum = Cfg.FillBufferEntries,
    localparam int unsigned PendIdW = $clog2(PendEntries),
    localparam int unsigned OwnerW = (MshrIdW > PendIdW) ? MshrIdW : PendIdW
) (
    input logic clk_i,
    input logic rst_ni,

    // new load misses and their owner
    input  logic                   ld_miss_valid_i,
    input  logic [LoadIdWidth-1:0] ld_miss_id_i,
    input  logic [ DwSelWidth-1:0] ld_miss_dw_i,
    input  logic [    DwBytes-1:0] ld_miss_overlay_mask_i,
    input  logic [     DwBits-1:0] ld_miss_overlay_data_i,
    input  logic                   ld_owner_pend_i,
    input  logic [     OwnerW-1:0] ld_owner_idx_i,
    output logic                   room1_o,
    output logic                   room2_o,

    // a pending line got its mshr
    input logic               relink_valid_i,
    input logic [PendIdW-1:0] relink_pend_i,
    input logic [MshrIdW-1:0] relink_mshr_i,

    // fill buffers
    input logic [FillNum-1:0]               fb_valid_i,
    input logic [FillNum-1:0][ MshrIdW-1:0] fb_mshr_i,
    input logic [FillNum-1:0]               fb_error_i,
    input logic [FillNum-1:0][LineBits-1:0] fb_data_i,

    // answers
    output logic                    fill_rsp_valid_o,
    output load_rsp_t               fill_rsp_o,
    input  logic                    fill_rsp_ready_i,
    output logic      [MshrNum-1:0] mshr_waiting_o
);

  localparam int unsigned PoolNum = Cfg.LoadWaitEntries;
  localparam int unsigned PoolIdW = $clog2(Cfg.LoadWaitEntries);
  localparam int unsigned OverlayNum = Cfg.OverlayEntries;
  localparam int unsigned OverlayIdW = $clog2(Cfg.OverlayEntries);
  localparam int unsigned FillIdW = (FillNum > 1) ? $clog2(FillNum) : 1;

  function automatic logic [PoolIdW-1:0] lowest_pool(input logic [PoolNum-1:0] vec);
    lowest_pool = '0;
    for (int i = PoolNum - 1; i >= 0; i--) begin
      if (vec[i]) lowest_pool = PoolIdW'(i);
    end
  endfunction

  function automatic logic [OwnerW-1:0] mshr_owner(input logic [MshrIdW-1:0] idx);
    mshr_owner = '0;
    mshr_owner[MshrIdW-1:0] = idx;
  endfunction

  function automatic logic [OverlayIdW-1:0] lowest_overlay(input logic [OverlayNum-1:0] vec);
    lowest_overlay = '0;
    for (int i = OverlayNum - 1; i >= 0; i--) begin
      if (vec[i]) lowest_overlay = OverlayIdW'(i);
    end
  endfunction

  // load-wait pool
  logic      [   PoolNum-1:0]                  pool_valid_q;
  logic      [   PoolNum-1:0]                  pool_pend_q;
  logic      [   PoolNum-1:0][     OwnerW-1:0] pool_owner_q;
  logic      [   PoolNum-1:0][LoadIdWidth-1:0] pool_id_q;
  logic      [   PoolNum-1:0][ DwSelWidth-1:0] pool_dw_q;
  logic      [   PoolNum-1:0]                  pool_has_overlay_q;
  logic      [   PoolNum-1:0][ OverlayIdW-1:0] pool_overlay_q;
  logic      [     PoolIdW:0]                  pool_count_q;

  // overlay table
  logic      [OverlayNum-1:0]                  overlay_valid_q;
  logic      [OverlayNum-1:0][    DwBytes-1:0] overlay_mask_q;
  logic      [OverlayNum-1:0][     DwBits-1:0] overlay_data_q;
  logic      [  OverlayIdW:0]                  overlay_count_q;

  // response register
  logic                                        rsp_valid_q;
  load_rsp_t                                   rsp_q;

  // allocation
  logic      [   PoolIdW-1:0]                  pool_pick;
  logic      [OverlayIdW-1:0]                  overlay_pick;
  logic                                        ld_has_overlay;

  assign pool_pick      = lowest_pool(~pool_valid_q);
  assign overlay_pick   = lowest_overlay(~overlay_valid_q);
  assign ld_has_overlay = |ld_miss_overlay_mask_i;

  // mshrs whose line sits in a fill buffer
  logic [MshrNum-1:0]              mshr_ready;
  logic [MshrNum-1:0][FillIdW-1:0] mshr_fb;

  always_comb begin
    mshr_ready = '0;
    mshr_fb    = '0;
    for (int f = 0; f < FillNum; f++) begin
      if (fb_valid_i[f]) begin
        mshr_ready[fb_mshr_i[f]] = 1'b1;
        mshr_fb[fb_mshr_i[f]]    = FillIdW'(f);
      end
    end
  end

  // answer selection
  logic      [        PoolNum-1:0]             candidate;
  logic      [        PoolIdW-1:0]             answer_idx;
  logic                                        answer;
  logic      [        FillIdW-1:0]             answer_fb;
  logic      [       LineBits-1:0]             answer_line;
  logic      [         DwBits-1:0]             answer_dw;
  logic      [LineBits/DwBits-1:0][DwBits-1:0] answer_words;
  logic      [         DwBits-1:0]             answer_data;
  logic      [     OverlayIdW-1:0]             answer_overlay;
  load_rsp_t                                   answer_rsp;

  always_comb begin
    for (int i = 0; i < PoolNum; i++) begin
      candidate[i] = pool_valid_q[i] && !pool_pend_q[i] && mshr_ready[pool_owner_q[i][MshrIdW-1:0]];
    end
  end

  assign answer_idx     = lowest_pool(candidate);
  assign answer         = |candidate && (!rsp_valid_q || fill_rsp_ready_i);
  assign answer_fb      = mshr_fb[pool_owner_q[answer_idx][MshrIdW-1:0]];
  assign answer_line    = fb_data_i[answer_fb];
  assign answer_words   = answer_line;
  assign answer_dw      = answer_words[pool_dw_q[answer_idx]];
  assign answer_overlay = pool_overlay_q[answer_idx];

  always_comb begin
    answer_data = answer_dw;
    if (pool_has_overlay_q[answer_idx]) begin
      for (int b = 0; b < DwBytes; b++) begin
        if (overlay_mask_q[answer_overlay][b]) begin
          answer_data[b*8+:8] = overlay_data_q[answer_overlay][b*8+:8];
        end
      end
    end
    answer_rsp       = '0;
    answer_rsp.id    = pool_id_q[answer_idx];
    answer_rsp.data  = answer_data;
    answer_rsp.error = fb_error_i[answer_fb];
  end

  // pool control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_valid_q       <= '0;
      pool_pend_q        <= '0;
      pool_owner_q       <= '0;
      pool_has_overlay_q <= '0;
      pool_overlay_q     <= '0;
      pool_count_q       <= '0;
      overlay_valid_q    <= '0;
      overlay_count_q    <= '0;
    end else begin
      if (relink_valid_i) begin
        for (int i = 0; i < PoolNum; i++) begin
          if (pool_valid_q[i] && pool_pend_q[i] &&
              (pool_owner_q[i][PendIdW-1:0] == relink_pend_i)) begin
            pool_pend_q[i]  <= 1'b0;
            pool_owner_q[i] <= mshr_owner(relink_mshr_i);
          end
        end
      end
      if (answer) begin
        pool_valid_q[answer_idx] <= 1'b0;
        if (pool_has_overlay_q[answer_idx]) begin
          overlay_valid_q[answer_overlay] <= 1'b0;
        end
      end
      if (ld_miss_valid_i) begin
        pool_valid_q[pool_pick]       <= 1'b1;
        pool_pend_q[pool_pick]        <= ld_owner_pend_i;
        pool_owner_q[pool_pick]       <= ld_owner_idx_i;
        pool_has_overlay_q[pool_pick] <= ld_has_overlay;
        pool_overlay_q[pool_pick]     <= overlay_pick;
        if (ld_has_overlay) begin
          overlay_valid_q[overlay_pick] <= 1'b1;
        end
      end
      pool_count_q <= pool_count_q + (PoolIdW + 1)'(ld_miss_valid_i) - (PoolIdW + 1)'(answer);
      overlay_count_q <= overlay_count_q + (OverlayIdW + 1)'(ld_miss_valid_i && ld_has_overlay) -
                         (OverlayIdW + 1)'(answer && pool_has_overlay_q[answer_idx]);
    end
  end

  // payload
  always_ff @(posedge clk_i) begin
    if (ld_miss_valid_i) begin
      pool_id_q[pool_pick] <= ld_miss_id_i;
      pool_dw_q[pool_pick] <= ld_miss_dw_i;
      if (ld_has_overlay) begin
        overlay_mask_q[overlay_pick] <= ld_miss_overlay_mask_i;
        overlay_data_q[overlay_pick] <= ld_miss_overlay_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else if (answer) begin
      rsp_valid_q <= 1'b1;
      rsp_q       <= answer_rsp;
    end else if (fill_rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  assign fill_rsp_valid_o = rsp_valid_q;
  assign fill_rsp_o = rsp_q;

  assign room1_o = (pool_count_q <= (PoolIdW + 1)'(PoolNum - 1)) &&
                   (overlay_count_q <= (OverlayIdW + 1)'(OverlayNum - 1));
  assign room2_o = (pool_count_q <= (PoolIdW + 1)'(PoolNum - 2)) &&
                   (overlay_count_q <= (OverlayIdW + 1)'(OverlayNum - 2));

  always_comb begin
    mshr_waiting_o = '0;
    for (int i = 0; i < PoolNum; i++) begin
      if (pool_valid_q[i] && !pool_pend_q[i]) begin
        mshr_waiting_o[pool_owner_q[i][MshrIdW-1:0]] = 1'b1;
      end
    end
  end

  function automatic logic [OverlayNum-1:0] overlay_owned();
    overlay_owned = '0;
    for (int i = 0; i < PoolNum; i++) begin
      if (pool_valid_q[i] && pool_has_overlay_q[i]) begin
        overlay_owned[pool_overlay_q[i]] = 1'b1;
      end
    end
  endfunction

  // assertions
  a_pool_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ld_miss_valid_i || !(&pool_valid_q));

  a_overlay_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ld_miss_valid_i && ld_has_overlay) || !(&overlay_valid_q));

  a_pool_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_count_q == ($countones(
      pool_valid_q
  )));

  a_overlay_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overlay_count_q == ($countones(
      overlay_valid_q
  )));

  a_overlay_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overlay_valid_q == overlay_owned());

  a_fill_buffer_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      fb_valid_i
  ) <= $countones(
      mshr_ready
  ));

  a_rsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      fill_rsp_valid_o && !fill_rsp_ready_i
  ) || (fill_rsp_valid_o && (fill_rsp_o == $past(
      fill_rsp_o
  ))));

  // occupancy
  c_wait_pool_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &pool_valid_q);

  c_overlay_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &overlay_valid_q);

endmodule
