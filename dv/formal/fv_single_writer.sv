module fv_single_writer
  import adl_pkg::*;
#(
    parameter bit SigBuild = 1'b0,
    parameter int unsigned HomeDepth = 2,
    parameter bit Focus = 1'b0,
    localparam adl_cfg_t Cfg = '{
        PaWidth: 44,
        Sets: 64,
        Ways: 8,
        LineBytes: 64,
        MshrEntries: 4,
        LoadWaitEntries: 2,
        OverlayEntries: 2,
        StoreBufferEntries: 6,
        WriteBackEntries: 2,
        FillBufferEntries: 1,
        SnoopQueueEntries: 2,
        MaxNesting: 1,
        SigEnable: SigBuild,
        SigBits: 2048,
        SigHashes: 4,
        LoadIdWidth: 6
    },
    localparam int unsigned MshrNum = Cfg.MshrEntries,
    localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries),
    localparam int unsigned WbNum = Cfg.WriteBackEntries,
    localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries),
    localparam int unsigned SnpNum = 2 * Cfg.SnoopQueueEntries,
    localparam int unsigned SnpIdW = $clog2(SnpNum)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           ld_req_valid_i,
    input adl_load_req_t  ld_req_i,
    input logic           st_req_valid_i,
    input adl_store_req_t st_req_i,
    input logic           ctrl_req_valid_i,
    input adl_ctrl_req_t  ctrl_req_i,
    input logic           abort_ready_i,
    input logic           irq_i,

    input logic          hn_link_ready_i,
    input logic          req_credit_i,
    input logic          fill_valid_i,
    input adl_fab_fill_t fill_i,
    input logic          ack_valid_i,
    input adl_fab_ack_t  ack_i,
    input logic          snp_valid_i,
    input adl_fab_snp_t  snp_i,
    input logic          rsp_credit_i,
    input logic          dat_wb_credit_i,
    input logic          dat_snp_credit_i
);

  localparam int unsigned CountW = 4;

  // block under proof
  logic                               ld_req_ready;
  logic                               ld_rsp_valid;
  adl_load_rsp_t                      ld_rsp;
  logic                               st_req_ready;
  logic                               ctrl_req_ready;
  logic                               ctrl_rsp_valid;
  adl_ctrl_rsp_t                      ctrl_rsp;
  logic                               abort_valid;
  adl_abort_t                         abort_report;
  logic                               link_ready;
  logic                               req_valid;
  adl_fab_req_t                       req;
  logic                               fill_credit;
  logic                               ack_credit;
  logic                               snp_credit;
  logic                               rsp_valid;
  adl_fab_rsp_t                       rsp;
  logic                               dat_valid;
  adl_fab_dat_t                       dat;
  logic          [ApbDataWidth-1:0]   prdata;
  logic                               pready;
  logic                               pslverr;

  adl_l1 #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ld_req_valid_i  (ld_req_valid_i),
      .ld_req_ready_o  (ld_req_ready),
      .ld_req_i        (ld_req_i),
      .ld_rsp_valid_o  (ld_rsp_valid),
      .ld_rsp_o        (ld_rsp),
      .st_req_valid_i  (st_req_valid_i),
      .st_req_ready_o  (st_req_ready),
      .st_req_i        (st_req_i),
      .ctrl_req_valid_i(ctrl_req_valid_i),
      .ctrl_req_ready_o(ctrl_req_ready),
      .ctrl_req_i      (ctrl_req_i),
      .ctrl_rsp_valid_o(ctrl_rsp_valid),
      .ctrl_rsp_o      (ctrl_rsp),
      .abort_valid_o   (abort_valid),
      .abort_ready_i   (abort_ready_i),
      .abort_o         (abort_report),
      .irq_i           (irq_i),
      .link_ready_o    (link_ready),
      .hn_link_ready_i (hn_link_ready_i),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_credit_i    (req_credit_i),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .fill_credit_o   (fill_credit),
      .ack_valid_i     (ack_valid_i),
      .ack_i           (ack_i),
      .ack_credit_o    (ack_credit),
      .snp_valid_i     (snp_valid_i),
      .snp_i           (snp_i),
      .snp_credit_o    (snp_credit),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .rsp_credit_i    (rsp_credit_i),
      .dat_valid_o     (dat_valid),
      .dat_o           (dat),
      .dat_wb_credit_i (dat_wb_credit_i),
      .dat_snp_credit_i(dat_snp_credit_i),
      .psel_i          (1'b0),
      .penable_i       (1'b0),
      .pwrite_i        (1'b0),
      .paddr_i         ('0),
      .pwdata_i        ('0),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr)
  );

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  fv_assume u_reset_first (.cond_i(!first_q || !rst_ni));

  // the watched line, picked by the solver and held; both tag macros keep the
  // word of its set
  logic [LineAddrWidth-1:0] line_q;
  logic [     SetWidth-1:0] line_set_x;
  logic [     TagWidth-1:0] line_tag_x;

  always_ff @(posedge clk_i) begin
    line_q <= line_q;
  end

  assign line_set_x = line_set(line_q);
  assign line_tag_x = line_tag(line_q);

  fv_assume u_watch_copy0 (
      .cond_i(u_dut.u_tag.u_copy0.gen_64x256.u_macro.watch_addr == line_set_x)
  );
  fv_assume u_watch_copy1 (
      .cond_i(u_dut.u_tag.u_copy1.gen_64x256.u_macro.watch_addr == line_set_x)
  );

  // core: requests held until taken, no load id reused while open, byte
  // enables set, control operations alone between loads and stores
  logic                      ld_wait_q;
  adl_load_req_t             ld_req_q;
  logic                      st_wait_q;
  adl_store_req_t            st_req_q;
  logic                      ctrl_wait_q;
  adl_ctrl_req_t             ctrl_req_q;
  logic                      ctrl_open_q;
  logic [2**LoadIdWidth-1:0] load_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_wait_q   <= 1'b0;
      st_wait_q   <= 1'b0;
      ctrl_wait_q <= 1'b0;
      ctrl_open_q <= 1'b0;
      load_open_q <= '0;
    end else begin
      ld_wait_q   <= ld_req_valid_i && !ld_req_ready;
      st_wait_q   <= st_req_valid_i && !st_req_ready;
      ctrl_wait_q <= ctrl_req_valid_i && !ctrl_req_ready;
      if (ctrl_req_valid_i && ctrl_req_ready) begin
        ctrl_open_q <= 1'b1;
      end else if (ctrl_rsp_valid) begin
        ctrl_open_q <= 1'b0;
      end
      if (ld_rsp_valid) begin
        load_open_q[ld_rsp.id] <= 1'b0;
      end
      if (ld_req_valid_i && ld_req_ready) begin
        load_open_q[ld_req_i.id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ld_req_q   <= ld_req_i;
    st_req_q   <= st_req_i;
    ctrl_req_q <= ctrl_req_i;
  end

  fv_assume u_load_held (.cond_i(!ld_wait_q || (ld_req_valid_i && ld_req_i == ld_req_q)));
  fv_assume u_store_held (.cond_i(!st_wait_q || (st_req_valid_i && st_req_i == st_req_q)));
  fv_assume u_ctrl_held (.cond_i(!ctrl_wait_q || (ctrl_req_valid_i && ctrl_req_i == ctrl_req_q)));
  fv_assume u_load_id (.cond_i(!ld_req_valid_i || !load_open_q[ld_req_i.id]));
  fv_assume u_load_be (.cond_i(!ld_req_valid_i || ld_req_i.be != '0));
  fv_assume u_store_be (.cond_i(!st_req_valid_i || st_req_i.be != '0));
  fv_assume u_ctrl_alone (
      .cond_i(!(ctrl_req_valid_i || ctrl_open_q) || !(ld_req_valid_i || st_req_valid_i))
  );

  // link: up once both sides are ready, and the home node stays ready until
  // the next reset
  logic hn_ready_q;
  logic link_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hn_ready_q <= 1'b0;
    end else begin
      hn_ready_q <= hn_link_ready_i;
    end
  end

  assign link_up = link_ready && hn_link_ready_i;

  fv_assume u_hn_stays (.cond_i(!hn_ready_q || hn_link_ready_i));

  // home-node credit pools: credits sent minus messages taken for REQ, RSP
  // out and both DAT out pools; credits taken minus messages sent for fills,
  // WB_ACK and snoops
  logic [CountW-1:0] req_out_q;
  logic [CountW-1:0] rsp_out_q;
  logic [CountW-1:0] wb_dat_out_q;
  logic [CountW-1:0] snp_dat_out_q;
  logic [CountW-1:0] fill_held_q;
  logic [CountW-1:0] ack_held_q;
  logic [CountW-1:0] snp_held_q;
  logic              wb_beat;
  logic              snp_beat;

  assign wb_beat  = dat_valid && dat.op == DatWriteBack;
  assign snp_beat = dat_valid && dat.op == DatSnoop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_q     <= '0;
      rsp_out_q     <= '0;
      wb_dat_out_q  <= '0;
      snp_dat_out_q <= '0;
      fill_held_q   <= '0;
      ack_held_q    <= '0;
      snp_held_q    <= '0;
    end else begin
      req_out_q     <= req_out_q + CountW'(req_credit_i) - CountW'(req_valid);
      rsp_out_q     <= rsp_out_q + CountW'(rsp_credit_i) - CountW'(rsp_valid);
      wb_dat_out_q  <= wb_dat_out_q + CountW'(dat_wb_credit_i) - CountW'(wb_beat);
      snp_dat_out_q <= snp_dat_out_q + CountW'(dat_snp_credit_i) - CountW'(snp_beat);
      fill_held_q   <= fill_held_q + CountW'(fill_credit) - CountW'(fill_valid_i);
      ack_held_q    <= ack_held_q + CountW'(ack_credit) - CountW'(ack_valid_i);
      snp_held_q    <= snp_held_q + CountW'(snp_credit) - CountW'(snp_valid_i);
    end
  end

  fv_assume u_req_credit (.cond_i(!req_credit_i || (link_up && req_out_q < CountW'(HomeDepth))));
  fv_assume u_rsp_credit (.cond_i(!rsp_credit_i || (link_up && rsp_out_q < CountW'(HomeDepth))));
  fv_assume u_wb_dat_credit (
      .cond_i(!dat_wb_credit_i || (link_up && wb_dat_out_q < CountW'(HomeDepth)))
  );
  fv_assume u_snp_dat_credit (
      .cond_i(!dat_snp_credit_i || (link_up && snp_dat_out_q < CountW'(HomeDepth)))
  );
  fv_assume u_fill_credit (.cond_i(!fill_valid_i || fill_held_q != '0));
  fv_assume u_ack_credit (.cond_i(!ack_valid_i || ack_held_q != '0));
  fv_assume u_snoop_credit (.cond_i(!snp_valid_i || snp_held_q != '0));

  // home node per read: line, whether it was RD_UNIQUE, and whether its fill
  // has come without its COMP_ACK yet
  logic                                   read_req;
  logic                                   wb_req;
  logic                                   comp_ack;
  logic                                   snoop_rsp;
  logic [    MshrIdW-1:0]                 fill_id;
  logic [      WbIdW-1:0]                 ack_id;
  logic [     SnpIdW-1:0]                 snoop_id;
  logic [     SnpIdW-1:0]                 snoop_rsp_id;
  logic [    MshrNum-1:0]                 read_out_q;
  logic [    MshrNum-1:0]                 read_unique_q;
  logic [    MshrNum-1:0]                 read_filled_q;
  logic [    MshrNum-1:0][LineAddrWidth-1:0] read_line_q;
  logic [      WbNum-1:0]                 wb_out_q;
  logic [      WbNum-1:0]                 wb_data_q;
  logic [     SnpNum-1:0]                 snoop_out_q;
  logic [     SnpNum-1:0]                 snoop_owed_q;
  logic [     SnpNum-1:0][LineAddrWidth-1:0] snoop_line_q;

  assign read_req     = req_valid && (req.op == ReqRdShared || req.op == ReqRdUnique);
  assign wb_req       = req_valid && (req.op == ReqWrBack || req.op == ReqWrClean);
  assign comp_ack     = rsp_valid && rsp.op == RspCompAck;
  assign snoop_rsp    = rsp_valid && rsp.op == RspSnoop;
  assign fill_id      = fill_i.id[MshrIdW-1:0];
  assign ack_id       = ack_i.id[WbIdW-1:0];
  assign snoop_id     = snp_i.id[SnpIdW-1:0];
  assign snoop_rsp_id = rsp.id[SnpIdW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_q    <= '0;
      read_unique_q <= '0;
      read_filled_q <= '0;
      read_line_q   <= '0;
      wb_out_q      <= '0;
      wb_data_q     <= '0;
      snoop_out_q   <= '0;
      snoop_owed_q  <= '0;
      snoop_line_q  <= '0;
    end else begin
      for (int m = 0; m < MshrNum; m++) begin
        if (read_req && req.id == TxnIdWidth'(m)) begin
          read_out_q[m]    <= 1'b1;
          read_unique_q[m] <= req.op == ReqRdUnique;
          read_line_q[m]   <= req.addr;
        end else if (fill_valid_i && fill_id == MshrIdW'(m)) begin
          read_out_q[m] <= 1'b0;
        end
        if (fill_valid_i && fill_id == MshrIdW'(m)) begin
          read_filled_q[m] <= 1'b1;
        end else if (comp_ack && rsp.id == TxnIdWidth'(m)) begin
          read_filled_q[m] <= 1'b0;
        end
      end
      for (int k = 0; k < WbNum; k++) begin
        if (wb_req && req.id == TxnIdWidth'(k)) begin
          wb_out_q[k] <= 1'b1;
        end else if (ack_valid_i && ack_id == WbIdW'(k)) begin
          wb_out_q[k] <= 1'b0;
        end
        if (wb_beat && dat.id == TxnIdWidth'(k)) begin
          wb_data_q[k] <= 1'b1;
        end else if (ack_valid_i && ack_id == WbIdW'(k)) begin
          wb_data_q[k] <= 1'b0;
        end
      end
      for (int s = 0; s < SnpNum; s++) begin
        if (snp_valid_i && snoop_id == SnpIdW'(s)) begin
          snoop_out_q[s]  <= 1'b1;
          snoop_line_q[s] <= snp_i.addr;
        end else if (snoop_rsp && snoop_rsp_id == SnpIdW'(s)) begin
          snoop_out_q[s] <= 1'b0;
        end
        if (snoop_rsp && snoop_rsp_id == SnpIdW'(s) && rsp.data) begin
          snoop_owed_q[s] <= 1'b1;
        end else if (snp_beat && dat.id == TxnIdWidth'(s)) begin
          snoop_owed_q[s] <= 1'b0;
        end
      end
    end
  end

  // Lines are serialized. A fill never meets an open snoop of its line, and
  // no snoop of a line comes with its fill or before its COMP_ACK.
  logic [MshrNum-1:0] snoop_blocked;
  logic [ SnpNum-1:0] fill_blocked;

  always_comb begin
    for (int m = 0; m < MshrNum; m++) begin
      snoop_blocked[m] = (read_filled_q[m] || (fill_valid_i && fill_id == MshrIdW'(m))) &&
                         read_line_q[m] == snp_i.addr;
    end
    for (int s = 0; s < SnpNum; s++) begin
      fill_blocked[s] = snoop_out_q[s] && snoop_line_q[s] == read_line_q[fill_id];
    end
  end

  fv_assume u_fill_request (
      .cond_i(!fill_valid_i || (fill_i.id < TxnIdWidth'(MshrNum) && read_out_q[fill_id]))
  );
  fv_assume u_fill_grant (
      .cond_i(!fill_valid_i || fill_i.error || fill_i.state == MesiE ||
              (fill_i.state == MesiS && !read_unique_q[fill_id]))
  );
  fv_assume u_fill_serial (.cond_i(!fill_valid_i || fill_blocked == '0));
  fv_assume u_ack_request (
      .cond_i(!ack_valid_i || (ack_i.id < TxnIdWidth'(WbNum) && wb_out_q[ack_id] &&
                               wb_data_q[ack_id]))
  );
  fv_assume u_snoop_id (
      .cond_i(!snp_valid_i || (snp_i.id < SnoopIdWidth'(SnpNum) && !snoop_out_q[snoop_id] &&
                               !snoop_owed_q[snoop_id]))
  );
  fv_assume u_snoop_serial (.cond_i(!snp_valid_i || snoop_blocked == '0));

  // Monitor of the watched line at the fabric port. A fill that grants E sets
  // unique, and a fill that grants S or fails clears it, as do an SNP_RSP for
  // the line and a WR_BACK of it. WR_CLEAN leaves the block the owner.
  logic              fill_x;
  logic              snoop_x;
  logic              unique_q;
  logic [ WbNum-1:0] wb_x_q;
  logic [ WbNum-1:0] wb_owner_q;
  logic [SnpNum-1:0] snoop_x_q;
  logic [SnpNum-1:0] owed_x_q;
  logic [SnpNum-1:0] owed_owner_q;
  logic              wb_owner_x;

  assign fill_x  = fill_valid_i && read_line_q[fill_id] == line_q;
  assign snoop_x = snoop_rsp && snoop_x_q[snoop_rsp_id];

  always_comb begin
    wb_owner_x = 1'b0;
    for (int k = 0; k < WbNum; k++) begin
      wb_owner_x |= wb_x_q[k] && wb_owner_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unique_q     <= 1'b0;
      wb_x_q       <= '0;
      wb_owner_q   <= '0;
      snoop_x_q    <= '0;
      owed_x_q     <= '0;
      owed_owner_q <= '0;
    end else begin
      if (fill_x) begin
        unique_q <= !fill_i.error && fill_i.state == MesiE;
      end else if (snoop_x || (req_valid && req.op == ReqWrBack && req.addr == line_q)) begin
        unique_q <= 1'b0;
      end
      for (int k = 0; k < WbNum; k++) begin
        if (wb_req && req.id == TxnIdWidth'(k)) begin
          wb_x_q[k]     <= req.addr == line_q;
          wb_owner_q[k] <= unique_q;
        end else if (ack_valid_i && ack_id == WbIdW'(k)) begin
          wb_x_q[k] <= 1'b0;
        end
      end
      for (int s = 0; s < SnpNum; s++) begin
        if (snp_valid_i && snoop_id == SnpIdW'(s)) begin
          snoop_x_q[s] <= snp_i.addr == line_q;
        end
        if (snoop_rsp && snoop_rsp_id == SnpIdW'(s) && rsp.data) begin
          owed_x_q[s]     <= snoop_x_q[s];
          owed_owner_q[s] <= unique_q || wb_owner_x;
        end
      end
    end
  end

  // ways of the watched set that hold the line in E or M, by either tag copy
  logic [NumWays-1:0][TagWidth-1:0] copy0_row;
  logic [NumWays-1:0][TagWidth-1:0] copy1_row;
  logic [NumWays-1:0]               held_e;
  logic [NumWays-1:0]               held_m;

  assign copy0_row = u_dut.u_tag.u_copy0.gen_64x256.u_macro.word_q;
  assign copy1_row = u_dut.u_tag.u_copy1.gen_64x256.u_macro.word_q;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      logic tag_x;
      tag_x = copy0_row[w] == line_tag_x || copy1_row[w] == line_tag_x;
      held_e[w] = tag_x && u_dut.u_tag.mesi_q[line_set_x][w] == MesiE;
      held_m[w] = tag_x && u_dut.u_tag.mesi_q[line_set_x][w] == MesiM;
    end
  end

  // single writer
  fv_assert p_held_unique (
      .rst_ni(rst_ni),
      .cond_i((held_e | held_m) == '0 || unique_q)
  );

  fv_assert p_writeback_unique (
      .rst_ni(rst_ni),
      .cond_i(!(wb_req && req.addr == line_q) || unique_q)
  );

  fv_assert p_snoop_data_owner (
      .rst_ni(rst_ni),
      .cond_i(!(snoop_x && rsp.data) || unique_q || wb_owner_x)
  );

  // a beat can leave in the cycle of its message
  logic              wb_beat_x;
  logic              wb_beat_owner;
  logic              snoop_beat_x;
  logic              snoop_beat_owner;
  logic [ WbIdW-1:0] beat_wb_id;
  logic [SnpIdW-1:0] beat_snoop_id;

  assign beat_wb_id    = dat.id[WbIdW-1:0];
  assign beat_snoop_id = dat.id[SnpIdW-1:0];

  always_comb begin
    if (wb_req && req.id == dat.id) begin
      wb_beat_x     = req.addr == line_q;
      wb_beat_owner = unique_q;
    end else begin
      wb_beat_x     = dat.id < TxnIdWidth'(WbNum) && wb_x_q[beat_wb_id];
      wb_beat_owner = wb_owner_q[beat_wb_id];
    end
    if (snoop_rsp && rsp.data && rsp.id == dat.id) begin
      snoop_beat_x     = snoop_x;
      snoop_beat_owner = unique_q || wb_owner_x;
    end else begin
      snoop_beat_x     = dat.id < TxnIdWidth'(SnpNum) && owed_x_q[beat_snoop_id];
      snoop_beat_owner = owed_owner_q[beat_snoop_id];
    end
  end

  fv_assert p_wb_beat_owner (
      .rst_ni(rst_ni),
      .cond_i(!(wb_beat && wb_beat_x) || wb_beat_owner)
  );

  fv_assert p_snoop_beat_owner (
      .rst_ni(rst_ni),
      .cond_i(!(snp_beat && snoop_beat_x) || snoop_beat_owner)
  );

  // The cover run narrows the environment, so each trace it finds is also a
  // trace of the proof. Every core access and every snoop is to the watched
  // line, the home node is ready from the start and returns each credit as
  // soon as it may, fills never fail, and no interrupt comes.
  if (Focus) begin : gen_focus
    fv_assume u_focus_load (
        .cond_i(!ld_req_valid_i || (dw_line(ld_req_i.addr) == line_q && ld_req_i.be == '1))
    );
    fv_assume u_focus_store (
        .cond_i(!st_req_valid_i || (dw_line(st_req_i.addr) == line_q && st_req_i.be == '1 &&
                                    st_req_i.data == '0))
    );
    fv_assume u_focus_snoop (.cond_i(!snp_valid_i || snp_i.addr == line_q));
    fv_assume u_focus_home (
        .cond_i(hn_link_ready_i && !irq_i && abort_ready_i && !fill_i.error &&
                fill_i.data == '0 &&
                req_credit_i == (link_up && req_out_q < CountW'(HomeDepth)) &&
                rsp_credit_i == (link_up && rsp_out_q < CountW'(HomeDepth)) &&
                dat_wb_credit_i == (link_up && wb_dat_out_q < CountW'(HomeDepth)) &&
                dat_snp_credit_i == (link_up && snp_dat_out_q < CountW'(HomeDepth)))
    );
  end

  // Reachability within the proof depth. A fill granting E is first
  // installed at step 15. M, owner data, a downgrade by a snoop and a
  // write-back of the line all come later than the depth that fits the time
  // budget.
  fv_cover c_held_e (
      .rst_ni(rst_ni),
      .cond_i(held_e != '0)
  );

endmodule
