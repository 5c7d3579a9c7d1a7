module adl_miss_fabric
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg,
    parameter type fab_req_t = adl_fab_req_t,
    parameter type fab_dat_t = adl_fab_dat_t,
    parameter int unsigned CreditWidth = 5,
    localparam int unsigned MshrNum = Cfg.MshrEntries,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbNum = Cfg.WriteBackEntries,
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // REQ out
    output logic                                      req_valid_o,
    output fab_req_t                                  req_o,
    input  logic                                      req_credit_i,
    input  logic     [MshrNum-1:0]                    mshr_req_ready_i,
    input  logic     [MshrNum-1:0][LineAddrWidth-1:0] mshr_line_i,
    input  logic     [MshrNum-1:0]                    mshr_unique_i,
    output logic                                      mshr_req_sent_o,
    output logic     [MshrIdW-1:0]                    mshr_req_id_o,
    input  logic     [  WbNum-1:0]                    wb_req_pending_i,
    input  logic     [  WbNum-1:0][LineAddrWidth-1:0] wb_line_i,
    input  logic     [  WbNum-1:0]                    wb_clean_i,
    output logic                                      wb_req_sent_o,
    output logic     [  WbIdW-1:0]                    wb_req_idx_o,

    // DAT out
    output logic                               dat_valid_o,
    output fab_dat_t                           dat_o,
    input  logic                               dat_wb_credit_i,
    input  logic                               dat_snp_credit_i,
    input  logic                               snp_dat_valid_i,
    input  fab_dat_t                           snp_dat_i,
    output logic                               snp_dat_ready_o,
    input  logic     [WbNum-1:0]               wb_dat_ready_i,
    input  logic     [WbNum-1:0][LineBits-1:0] wb_data_i,
    output logic                               wb_dat_sent_o,
    output logic     [WbIdW-1:0]               wb_dat_idx_o,

    // credits returned to the home node
    input  logic                             fill_valid_i,
    input  logic                             fb_free_i,
    input  logic [Cfg.FillBufferEntries-1:0] fb_valid_i,
    output logic                             fill_credit_o,
    input  logic                             ack_valid_i,
    output logic                             ack_credit_o
);

  localparam int unsigned FillNum = Cfg.FillBufferEntries;
  localparam int unsigned FillCountW = $clog2(Cfg.FillBufferEntries + 1);
  localparam int unsigned AckCountW = $clog2(Cfg.WriteBackEntries + 1);
  localparam logic [CreditWidth-1:0] CreditMax = '1;

  function automatic logic [WbIdW-1:0] lowest_wb(input logic [WbNum-1:0] vec);
    lowest_wb = '0;
    for (int i = WbNum - 1; i >= 0; i--) begin
      if (vec[i]) lowest_wb = WbIdW'(i);
    end
  endfunction

  // first ready mshr at or after the round-robin pointer, wrapping at MshrNum
  function automatic logic [MshrIdW-1:0] rotate_pick(input logic [MshrIdW-1:0] start,
                                                     input logic [MshrNum-1:0] mask);
    int unsigned idx;
    rotate_pick = start;
    for (int i = MshrNum - 1; i >= 0; i--) begin
      idx = int'(start) + i;
      if (idx >= MshrNum) idx -= MshrNum;
      if (mask[idx]) rotate_pick = MshrIdW'(idx);
    end
  endfunction

  logic     [CreditWidth-1:0] req_credits_q;
  logic     [CreditWidth-1:0] wb_credits_q;
  logic     [CreditWidth-1:0] snp_credits_q;
  logic     [    MshrIdW-1:0] rr_q;

  // REQ arbitration, write-backs first because they free victim slots
  logic                       req_any_wb;
  logic                       req_any_mshr;
  logic     [      WbIdW-1:0] req_wb_pick;
  logic     [    MshrIdW-1:0] req_mshr_pick;
  logic                       req_load;
  fab_req_t                   req_next;

  assign req_any_wb    = |wb_req_pending_i;
  assign req_any_mshr  = |mshr_req_ready_i;
  assign req_wb_pick   = lowest_wb(wb_req_pending_i);
  assign req_mshr_pick = rotate_pick(rr_q, mshr_req_ready_i);
  assign req_load      = (req_any_wb || req_any_mshr) && (req_credits_q != '0);

  always_comb begin
    req_next = '0;
    if (req_any_wb) begin
      req_next.op   = wb_clean_i[req_wb_pick] ? ReqWrClean : ReqWrBack;
      req_next.id   = TxnIdWidth'(req_wb_pick);
      req_next.addr = wb_line_i[req_wb_pick];
    end else begin
      req_next.op   = mshr_unique_i[req_mshr_pick] ? ReqRdUnique : ReqRdShared;
      req_next.id   = TxnIdWidth'(req_mshr_pick);
      req_next.addr = mshr_line_i[req_mshr_pick];
    end
  end

  assign wb_req_sent_o   = req_load && req_any_wb;
  assign wb_req_idx_o    = req_wb_pick;
  assign mshr_req_sent_o = req_load && !req_any_wb;
  assign mshr_req_id_o   = req_mshr_pick;

  // DAT out arbitration, snoop data first
  logic                 snp_load;
  logic                 wb_load;
  logic     [WbIdW-1:0] wb_dat_pick;
  fab_dat_t             dat_next;

  assign snp_dat_ready_o = snp_credits_q != '0;
  assign snp_load        = snp_dat_valid_i && snp_dat_ready_o;
  assign wb_dat_pick     = lowest_wb(wb_dat_ready_i);
  assign wb_load         = !snp_load && |wb_dat_ready_i && (wb_credits_q != '0);

  always_comb begin
    dat_next = '0;
    if (snp_load) begin
      dat_next = snp_dat_i;
    end else begin
      dat_next.op   = DatWriteBack;
      dat_next.id   = TxnIdWidth'(wb_dat_pick);
      dat_next.data = wb_data_i[wb_dat_pick];
    end
  end

  assign wb_dat_sent_o = wb_load;
  assign wb_dat_idx_o  = wb_dat_pick;

  // A message takes its credit when it enters the output register and leaves in the
  // next cycle, so no pin depends on the 512-bit select or on a same-cycle input.
  logic     req_valid_q;
  fab_req_t req_q;
  logic     dat_valid_q;
  fab_dat_t dat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q   <= 1'b0;
      dat_valid_q   <= 1'b0;
      req_credits_q <= '0;
      wb_credits_q  <= '0;
      snp_credits_q <= '0;
      rr_q          <= '0;
    end else begin
      req_valid_q   <= req_load;
      dat_valid_q   <= snp_load || wb_load;
      req_credits_q <= req_credits_q + CreditWidth'(req_credit_i) - CreditWidth'(req_load);
      wb_credits_q  <= wb_credits_q + CreditWidth'(dat_wb_credit_i) - CreditWidth'(wb_load);
      snp_credits_q <= snp_credits_q + CreditWidth'(dat_snp_credit_i) - CreditWidth'(snp_load);
      if (mshr_req_sent_o) begin
        rr_q <= (req_mshr_pick == MshrIdW'(MshrNum - 1)) ? '0 : req_mshr_pick + 1'b1;
      end
    end
  end

  // the payloads are reset too, so no output pin is unknown after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      dat_q <= '0;
    end else begin
      if (req_load) begin
        req_q <= req_next;
      end
      if (snp_load || wb_load) begin
        dat_q <= dat_next;
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;
  assign dat_valid_o = dat_valid_q;
  assign dat_o       = dat_q;

  // credits owed to the home node: full depth after link up, then one per freed slot
  logic [FillCountW-1:0] fill_owed_q;
  logic [FillCountW-1:0] fill_out_q;
  logic                  fill_credit_q;
  logic                  fill_credit_load;
  logic [ AckCountW-1:0] ack_owed_q;
  logic [ AckCountW-1:0] ack_out_q;
  logic                  ack_credit_q;
  logic                  ack_credit_load;

  assign fill_credit_load = link_up_i && (fill_owed_q != '0);
  assign ack_credit_load  = link_up_i && (ack_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_owed_q   <= FillCountW'(FillNum);
      fill_out_q    <= '0;
      fill_credit_q <= 1'b0;
      ack_owed_q    <= AckCountW'(WbNum);
      ack_out_q     <= '0;
      ack_credit_q  <= 1'b0;
    end else begin
      fill_credit_q <= fill_credit_load;
      ack_credit_q  <= ack_credit_load;
      fill_owed_q   <= fill_owed_q - FillCountW'(fill_credit_load) + FillCountW'(fb_free_i);
      fill_out_q    <= fill_out_q + FillCountW'(fill_credit_q) - FillCountW'(fill_valid_i);
      ack_owed_q    <= ack_owed_q - AckCountW'(ack_credit_load) + AckCountW'(ack_valid_i);
      ack_out_q     <= ack_out_q + AckCountW'(ack_credit_q) - AckCountW'(ack_valid_i);
    end
  end

  assign fill_credit_o = fill_credit_q;
  assign ack_credit_o  = ack_credit_q;

  // assertions
  a_req_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_load || (req_credits_q != '0));

  a_dat_wb_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_load || (wb_credits_q != '0));

  a_dat_snp_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !snp_load || (snp_credits_q != '0));

  a_snp_dat_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !snp_dat_valid_i || (snp_dat_i.op == DatSnoop));

  a_snoop_data_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb_load && snp_dat_valid_i && snp_dat_ready_o));

  a_req_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(req_credit_i && !req_load && (req_credits_q == CreditMax)));

  a_wb_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dat_wb_credit_i && !wb_load && (wb_credits_q == CreditMax)));

  a_snp_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dat_snp_credit_i && !snp_load && (snp_credits_q == CreditMax)));

  a_fill_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_valid_i || (fill_out_q != '0));

  a_fill_credit_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (FillCountW + 1)'(fill_owed_q) + (FillCountW + 1)'(fill_out_q) +
    (FillCountW + 1)'(fill_credit_q) + (FillCountW + 1)'($countones(
      fb_valid_i
  )) == (FillCountW + 1)'(FillNum));

  a_ack_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ack_valid_i || (ack_out_q != '0));

  a_ack_credit_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (AckCountW + 1)'(ack_owed_q) + (AckCountW + 1)'(ack_out_q) + (AckCountW + 1)'(ack_credit_q) ==
    (AckCountW + 1)'(WbNum));

  a_no_credit_before_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_credit_o || ack_credit_o) |-> $past(
      link_up_i
  ));

  // a write-back beat leaves after the REQ of its id, snoop beats in acceptance order
  logic [WbNum-1:0] wb_req_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_req_out_q <= '0;
    end else begin
      for (int k = 0; k < WbNum; k++) begin
        if (req_valid_o && (req_o.op inside {ReqWrBack, ReqWrClean}) &&
            (req_o.id == TxnIdWidth'(k))) begin
          wb_req_out_q[k] <= 1'b1;
        end else if (dat_valid_o && (dat_o.op == DatWriteBack) && (dat_o.id == TxnIdWidth'(k))) begin
          wb_req_out_q[k] <= 1'b0;
        end
      end
    end
  end

  a_wb_beat_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dat_valid_o && (dat_o.op == DatWriteBack)) || wb_req_out_q[dat_o.id[WbIdW-1:0]]);

  a_req_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o == $past(req_load));

  a_snoop_beat_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      snp_load
  ) |-> dat_valid_o && dat_o == $past(
      snp_dat_i
  ));

  // credits exhausted with a message waiting
  c_req_credit_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_credits_q == '0 && (req_any_wb || req_any_mshr));

  c_dat_wb_credit_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_credits_q == '0 && |wb_dat_ready_i);

  c_dat_snp_credit_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snp_credits_q == '0 && snp_dat_valid_i);

  // output registers and arbitration
  c_snoop_beat_over_wb :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snp_load && |wb_dat_ready_i && (wb_credits_q != '0));

  c_wr_clean_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o && req_o.op == ReqWrClean);

  c_back_to_back_req :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o && req_load);

endmodule
