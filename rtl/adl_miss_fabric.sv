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

  // first ready mshr at or after the round-robin pointer
  function automatic logic [MshrIdW-1:0] rotate_pick(input logic [MshrIdW-1:0] start,
                                                     input logic [MshrNum-1:0] mask);
    logic [MshrIdW-1:0] idx;
    rotate_pick = start;
    for (int i = MshrNum - 1; i >= 0; i--) begin
      idx = start + MshrIdW'(i);
      if (mask[idx]) rotate_pick = idx;
    end
  endfunction

  logic [CreditWidth-1:0] req_credits_q;
  logic [CreditWidth-1:0] wb_credits_q;
  logic [CreditWidth-1:0] snp_credits_q;
  logic [    MshrIdW-1:0] rr_q;

  // REQ arbitration, write-backs first because they free victim slots
  logic                   req_any_wb;
  logic                   req_any_mshr;
  logic [      WbIdW-1:0] req_wb_pick;
  logic [    MshrIdW-1:0] req_mshr_pick;
  logic                   req_send;

  assign req_any_wb    = |wb_req_pending_i;
  assign req_any_mshr  = |mshr_req_ready_i;
  assign req_wb_pick   = lowest_wb(wb_req_pending_i);
  assign req_mshr_pick = rotate_pick(rr_q, mshr_req_ready_i);
  assign req_send      = (req_any_wb || req_any_mshr) && (req_credits_q != '0);

  always_comb begin
    req_o = '0;
    if (req_any_wb) begin
      req_o.op   = ReqWrBack;
      req_o.id   = TxnIdWidth'(req_wb_pick);
      req_o.addr = wb_line_i[req_wb_pick];
    end else begin
      req_o.op   = mshr_unique_i[req_mshr_pick] ? ReqRdUnique : ReqRdShared;
      req_o.id   = TxnIdWidth'(req_mshr_pick);
      req_o.addr = mshr_line_i[req_mshr_pick];
    end
  end

  assign req_valid_o     = req_send;
  assign wb_req_sent_o   = req_send && req_any_wb;
  assign wb_req_idx_o    = req_wb_pick;
  assign mshr_req_sent_o = req_send && !req_any_wb;
  assign mshr_req_id_o   = req_mshr_pick;

  // DAT out, snoop data first
  logic             snp_send;
  logic             wb_send;
  logic [WbIdW-1:0] wb_dat_pick;

  assign snp_dat_ready_o = snp_credits_q != '0;
  assign snp_send        = snp_dat_valid_i && snp_dat_ready_o;
  assign wb_dat_pick     = lowest_wb(wb_dat_ready_i);
  assign wb_send         = !snp_send && |wb_dat_ready_i && (wb_credits_q != '0);

  always_comb begin
    dat_o = '0;
    if (snp_send) begin
      dat_o = snp_dat_i;
    end else begin
      dat_o.op   = DatWriteBack;
      dat_o.id   = TxnIdWidth'(wb_dat_pick);
      dat_o.data = wb_data_i[wb_dat_pick];
    end
  end

  assign dat_valid_o   = snp_send || wb_send;
  assign wb_dat_sent_o = wb_send;
  assign wb_dat_idx_o  = wb_dat_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credits_q <= '0;
      wb_credits_q  <= '0;
      snp_credits_q <= '0;
      rr_q          <= '0;
    end else begin
      req_credits_q <= req_credits_q + CreditWidth'(req_credit_i) - CreditWidth'(req_send);
      wb_credits_q  <= wb_credits_q + CreditWidth'(dat_wb_credit_i) - CreditWidth'(wb_send);
      snp_credits_q <= snp_credits_q + CreditWidth'(dat_snp_credit_i) - CreditWidth'(snp_send);
      if (mshr_req_sent_o) begin
        rr_q <= req_mshr_pick + 1'b1;
      end
    end
  end

  // credits owed to the home node: full depth after link up, then one per freed slot
  logic [FillCountW-1:0] fill_owed_q;
  logic [FillCountW-1:0] fill_out_q;
  logic [ AckCountW-1:0] ack_owed_q;
  logic [ AckCountW-1:0] ack_out_q;

  assign fill_credit_o = link_up_i && (fill_owed_q != '0);
  assign ack_credit_o  = link_up_i && (ack_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_owed_q <= FillCountW'(FillNum);
      fill_out_q  <= '0;
      ack_owed_q  <= AckCountW'(WbNum);
      ack_out_q   <= '0;
    end else begin
      fill_owed_q <= fill_owed_q - FillCountW'(fill_credit_o) + FillCountW'(fb_free_i);
      fill_out_q  <= fill_out_q + FillCountW'(fill_credit_o) - FillCountW'(fill_valid_i);
      ack_owed_q  <= ack_owed_q - AckCountW'(ack_credit_o) + AckCountW'(ack_valid_i);
      ack_out_q   <= ack_out_q + AckCountW'(ack_credit_o) - AckCountW'(ack_valid_i);
    end
  end

  // assertions
  a_req_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_valid_o || (req_credits_q != '0));

  a_dat_wb_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dat_valid_o && (dat_o.op == DatWriteBack)) || (wb_credits_q != '0));

  a_dat_snp_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dat_valid_o && (dat_o.op == DatSnoop)) || (snp_credits_q != '0));

  a_snp_dat_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !snp_dat_valid_i || (snp_dat_i.op == DatSnoop));

  a_req_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(req_credit_i && !req_send && (req_credits_q == CreditMax)));

  a_wb_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dat_wb_credit_i && !wb_send && (wb_credits_q == CreditMax)));

  a_snp_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(dat_snp_credit_i && !snp_send && (snp_credits_q == CreditMax)));

  a_fill_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_valid_i || (fill_out_q != '0));

  a_fill_credit_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (FillCountW + 1)'(fill_owed_q) + (FillCountW + 1)'(fill_out_q) +
    (FillCountW + 1)'($countones(
      fb_valid_i
  )) == (FillCountW + 1)'(FillNum));

  a_ack_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ack_valid_i || (ack_out_q != '0));

  a_ack_credit_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (AckCountW + 1)'(ack_owed_q) + (AckCountW + 1)'(ack_out_q) == (AckCountW + 1)'(WbNum));

  a_no_credit_before_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_up_i || (!fill_credit_o && !ack_credit_o));

  // credits exhausted with a message waiting
  c_req_credit_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_credits_q == '0 && (req_any_wb || req_any_mshr));

  c_dat_wb_credit_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_credits_q == '0 && |wb_dat_ready_i);

  c_dat_snp_credit_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snp_credits_q == '0 && snp_dat_valid_i);

endmodule
