module tb_miss_bench
  import adl_pkg::*;
#(
    parameter string Name = "base",
    parameter int unsigned MshrEntries = 8,
    parameter int unsigned WriteBackEntries = 4,
    parameter int unsigned FillBufferEntries = 2,
    parameter int unsigned LoadWaitEntries = 32,
    parameter int unsigned OverlayEntries = 4,
    parameter bit SigEnable = 1'b0,
    parameter int unsigned SeedOffset = 0
) (
    output logic done_o
);

  localparam adl_cfg_t Cfg = '{
      PaWidth: AdlBaseCfg.PaWidth,
      Sets: AdlBaseCfg.Sets,
      Ways: AdlBaseCfg.Ways,
      LineBytes: AdlBaseCfg.LineBytes,
      MshrEntries: MshrEntries,
      LoadWaitEntries: LoadWaitEntries,
      OverlayEntries: OverlayEntries,
      StoreBufferEntries: AdlBaseCfg.StoreBufferEntries,
      WriteBackEntries: WriteBackEntries,
      FillBufferEntries: FillBufferEntries,
      SnoopQueueEntries: AdlBaseCfg.SnoopQueueEntries,
      MaxNesting: AdlBaseCfg.MaxNesting,
      SigEnable: SigEnable,
      SigBits: AdlBaseCfg.SigBits,
      SigHashes: AdlBaseCfg.SigHashes,
      LoadIdWidth: AdlBaseCfg.LoadIdWidth
  };
  localparam int unsigned MshrNum = Cfg.MshrEntries;
  localparam int unsigned MshrIdW = $clog2(Cfg.MshrEntries);
  localparam int unsigned WbNum = Cfg.WriteBackEntries;
  localparam int unsigned WbIdW = $clog2(Cfg.WriteBackEntries);
  localparam int unsigned PoolNum = Cfg.LoadWaitEntries;
  localparam int unsigned OverlayNum = Cfg.OverlayEntries;
  localparam int unsigned LoadIds = 2 ** LoadIdWidth;
  localparam int unsigned StoreSlots = Cfg.StoreBufferEntries;
  localparam int unsigned MshrBusyW = $clog2(Cfg.MshrEntries + 1);

  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [LineBits-1:0] data_t;

  // clock and reset
  logic clk;
  logic rst_n;
  logic link_up;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // dut ports
  logic                                                   req_valid;
  adl_fab_req_t                                           req;
  logic                                                   req_credit;
  logic                                                   fill_valid;
  adl_fab_fill_t                                          fill;
  logic                                                   fill_credit;
  logic                                                   ack_valid;
  adl_fab_ack_t                                           ack;
  logic                                                   ack_credit;
  logic                                                   dat_valid;
  adl_fab_dat_t                                           dat;
  logic                                                   dat_wb_credit;
  logic                                                   dat_snp_credit;
  adl_line_state_t [           NumSets-1:0][ NumWays-1:0] line_state_drv;
  logic            [           NumSets-1:0][ LruBits-1:0] lru_drv;
  logic            [Cfg.FillBufferEntries-1:0][SetWidth-1:0] fill_state_set;
  adl_line_state_t [Cfg.FillBufferEntries-1:0][ NumWays-1:0] fill_state;
  logic            [Cfg.FillBufferEntries-1:0][ LruBits-1:0] fill_lru;
  logic                                                   ld_miss_valid;
  adl_load_miss_t                                         ld_miss;
  logic                                                   ld_miss_room1;
  logic                                                   ld_miss_room2;
  logic                                                   dr_miss_valid;
  adl_drain_miss_t                                        dr_miss;
  logic                                                   dr_miss_ready;
  logic            [           MshrIdW-1:0]               dr_miss_id;
  logic                                                   fill_rsp_valid;
  adl_load_rsp_t                                          fill_rsp;
  logic                                                   fill_rsp_ready;
  logic                                                   mshr_done_valid;
  logic            [           MshrIdW-1:0]               mshr_done_id;
  logic                                                   mshr_done_error;
  logic            [           MshrNum-1:0]               sb_mshr_wait;
  logic            [         MshrBusyW-1:0]               mshr_busy;
  logic                                                   fill_tag_rd_req;
  logic            [          SetWidth-1:0]               fill_tag_rd_set;
  logic                                                   fill_tag_rd_gnt;
  logic            [           NumWays-1:0][TagWidth-1:0] held_drv;
  logic                                                   fill_tag_wr_req;
  logic            [          SetWidth-1:0]               fill_tag_wr_set;
  logic            [          WayWidth-1:0]               fill_tag_wr_way;
  logic            [          TagWidth-1:0]               fill_tag_wr_tag;
  adl_mesi_e                                              fill_tag_wr_state;
  logic                                                   fill_tag_wr_r;
  logic                                                   fill_tag_wr_gnt;
  logic                                                   victim_inval_valid;
  logic            [          SetWidth-1:0]               victim_inval_set;
  logic            [          WayWidth-1:0]               victim_inval_way;
  logic                                                   clean_ack_valid;
  logic            [          SetWidth-1:0]               clean_ack_set;
  logic            [          WayWidth-1:0]               clean_ack_way;
  logic                                                   fill_data_req;
  logic                                                   fill_data_we;
  logic            [          WayWidth-1:0]               fill_data_way;
  logic            [DataMacroAddrWidth-1:0]               fill_data_row;
  logic            [           RowBits-1:0]               fill_data_wdata;
  logic                                                   fill_data_gnt;
  logic            [           RowBits-1:0]               rdata_drv;
  line_t                                                  snp_miss_line;
  logic                                                   snp_wb_hit;
  logic            [             WbIdW-1:0]               snp_wb_id;
  logic                                                   snp_mshr_hit;
  logic            [             WbIdW-1:0]               snp_wb_rd_id;
  data_t                                                  snp_wb_rd_data;
  logic                                                   snp_wb_rd_ready;
  logic            [             WbNum-1:0]               snp_wb_hold;
  logic                                                   snp_dat_valid;
  adl_fab_dat_t                                           snp_dat;
  logic                                                   snp_dat_ready;
  logic                                                   comp_ack_valid;
  logic            [           MshrIdW-1:0]               comp_ack_id;
  logic                                                   comp_ack_ready;
  logic            [          SetWidth-1:0]               victim_set;
  logic            [           NumWays-1:0]               fill_resv_ways;
  logic                                                   snp_miss_valid;
  logic                                                   snp_rd_drv;
  logic            [          WayWidth-1:0]               snp_way_drv;
  logic            [           NumWays-1:0]               busy_drv;
  logic                                                   busy_any_drv;
  logic                                                   dr_d1_valid;
  line_t                                                  dr_d1_line;
  logic                                                   dr_d1_tx;
  logic                                                   dr_clean_busy;
  logic                                                   dr_clean_valid;
  line_t                                                  dr_clean_line;
  logic            [          WayWidth-1:0]               dr_clean_way;
  logic                                                   dr_clean_ready;
  logic                                                   tx_active;
  logic                                                   tx_abort;
  logic                                                   tx_abort_req;
  logic                                                   victim_hold;
  logic                                                   tx_busy;
  logic                                                   capacity_abort;
  logic                                                   sig_insert_valid;
  line_t                                                  sig_insert_line;
  logic                                                   fill_error_event;

  // grant and ready randomisation, decided one edge ahead
  logic                                                   tag_rd_free;
  logic                                                   tag_wr_free;

  assign fill_tag_rd_gnt = fill_tag_rd_req && tag_rd_free;
  assign fill_tag_wr_gnt = fill_tag_wr_req && tag_wr_free;
  // the data grant that adl_data gives the fill engine: the snoop read goes first on its way
  assign fill_data_gnt   = fill_data_req && !(snp_rd_drv && (snp_way_drv == fill_data_way));

  // set-indexed reads of adl_tag
  always_comb begin
    for (int f = 0; f < Cfg.FillBufferEntries; f++) begin
      fill_state[f] = line_state_drv[fill_state_set[f]];
      fill_lru[f]   = lru_drv[fill_state_set[f]];
    end
  end

  adl_miss #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .link_up_i           (link_up),
      .req_valid_o         (req_valid),
      .req_o               (req),
      .req_credit_i        (req_credit),
      .fill_valid_i        (fill_valid),
      .fill_i              (fill),
      .fill_credit_o       (fill_credit),
      .ack_valid_i         (ack_valid),
      .ack_i               (ack),
      .ack_credit_o        (ack_credit),
      .dat_valid_o         (dat_valid),
      .dat_o               (dat),
      .dat_wb_credit_i     (dat_wb_credit),
      .dat_snp_credit_i    (dat_snp_credit),
      .fill_state_set_o    (fill_state_set),
      .fill_state_i        (fill_state),
      .fill_lru_i          (fill_lru),
      .ld_miss_valid_i     (ld_miss_valid),
      .ld_miss_i           (ld_miss),
      .ld_miss_room1_o     (ld_miss_room1),
      .ld_miss_room2_o     (ld_miss_room2),
      .dr_miss_valid_i     (dr_miss_valid),
      .dr_miss_i           (dr_miss),
      .dr_miss_ready_o     (dr_miss_ready),
      .dr_miss_id_o        (dr_miss_id),
      .fill_rsp_valid_o    (fill_rsp_valid),
      .fill_rsp_o          (fill_rsp),
      .fill_rsp_ready_i    (fill_rsp_ready),
      .mshr_done_valid_o   (mshr_done_valid),
      .mshr_done_id_o      (mshr_done_id),
      .mshr_done_error_o   (mshr_done_error),
      .sb_mshr_wait_i      (sb_mshr_wait),
      .dr_d1_valid_i       (dr_d1_valid),
      .dr_d1_line_i        (dr_d1_line),
      .dr_d1_tx_i          (dr_d1_tx),
      .dr_clean_busy_o     (dr_clean_busy),
      .dr_clean_valid_i    (dr_clean_valid),
      .dr_clean_line_i     (dr_clean_line),
      .dr_clean_way_i      (dr_clean_way),
      .dr_clean_ready_o    (dr_clean_ready),
      .fill_tag_rd_req_o   (fill_tag_rd_req),
      .fill_tag_rd_set_o   (fill_tag_rd_set),
      .fill_tag_rd_gnt_i   (fill_tag_rd_gnt),
      .fill_tag_rd_tags_i  (held_drv),
      .fill_tag_wr_req_o   (fill_tag_wr_req),
      .fill_tag_wr_set_o   (fill_tag_wr_set),
      .fill_tag_wr_way_o   (fill_tag_wr_way),
      .fill_tag_wr_tag_o   (fill_tag_wr_tag),
      .fill_tag_wr_state_o (fill_tag_wr_state),
      .fill_tag_wr_r_o     (fill_tag_wr_r),
      .fill_tag_wr_gnt_i   (fill_tag_wr_gnt),
      .victim_inval_valid_o(victim_inval_valid),
      .victim_inval_set_o  (victim_inval_set),
      .victim_inval_way_o  (victim_inval_way),
      .clean_ack_valid_o   (clean_ack_valid),
      .clean_ack_set_o     (clean_ack_set),
      .clean_ack_way_o     (clean_ack_way),
      .fill_data_req_o     (fill_data_req),
      .fill_data_we_o      (fill_data_we),
      .fill_data_way_o     (fill_data_way),
      .fill_data_row_o     (fill_data_row),
      .fill_data_wdata_o   (fill_data_wdata),
      .fill_data_rdata_i   (rdata_drv),
      .fill_resv_ways_o    (fill_resv_ways),
      .snp_data_req_i      (snp_rd_drv),
      .snp_data_way_i      (snp_way_drv),
      .snp_miss_valid_i    (snp_miss_valid),
      .snp_miss_line_i     (snp_miss_line),
      .snp_wb_hit_o        (snp_wb_hit),
      .snp_wb_id_o         (snp_wb_id),
      .snp_mshr_hit_o      (snp_mshr_hit),
      .snp_wb_rd_id_i      (snp_wb_rd_id),
      .snp_wb_rd_data_o    (snp_wb_rd_data),
      .snp_wb_rd_ready_o   (snp_wb_rd_ready),
      .snp_wb_hold_i       (snp_wb_hold),
      .snp_dat_valid_i     (snp_dat_valid),
      .snp_dat_i           (snp_dat),
      .snp_dat_ready_o     (snp_dat_ready),
      .comp_ack_valid_o    (comp_ack_valid),
      .comp_ack_id_o       (comp_ack_id),
      .comp_ack_ready_i    (comp_ack_ready),
      .victim_set_o        (victim_set),
      .victim_busy_ways_i  (busy_drv),
      .victim_busy_any_i   (busy_any_drv),
      .tx_active_i         (tx_active),
      .tx_abort_i          (tx_abort),
      .victim_hold_i       (victim_hold),
      .tx_busy_o           (tx_busy),
      .capacity_abort_o    (capacity_abort),
      .sig_insert_valid_o  (sig_insert_valid),
      .sig_insert_line_o   (sig_insert_line),
      .fill_error_event_o  (fill_error_event),
      .mshr_busy_o         (mshr_busy)
  );

  // transaction control as adl_txc drives it: a capacity request aborts an active
  // transaction in the same cycle
  assign tx_abort = tx_active && (tx_abort_req || capacity_abort);

  // test knobs
  int hn_latency;
  int hn_latency_jitter;
  int hn_error_pct;
  int hn_shared_pct;
  int hn_ack_delay;
  int hn_credit_delay;
  int hn_req_depth;
  int hn_dat_wb_depth;
  int hn_dat_snp_depth;
  int tag_gnt_pct;
  bit tag_wr_block;
  bit rb_force;
  int data_gnt_pct;
  int comp_ack_pct;
  int fill_rsp_pct;
  int busy_pct;
  int hold_pct;
  int snp_dat_pct;
  int wb_read_pct;
  int drain_pct;
  logic [MshrNum-1:0] wait_force;
  bit hn_hold_acks;
  bit hn_hold_reqs;
  logic [NumWays-1:0] busy_force;
  bit hold_force;

  // failure
  function automatic void fail(input string msg);
    $display("[%s %0d] ERROR: %s", Name, cycle, msg);
    $fatal(1, "tb_miss failed");
  endfunction

  // golden memory and home-node memory, both start from a pattern
  data_t golden[line_t];
  data_t hn_mem[line_t];

  function automatic data_t pattern(input line_t line);
    data_t value;
    for (int i = 0; i < LineBits / 32; i++) begin
      value[i*32+:32] = (32'(line) * 32'h9e37_79b1) ^ (32'(i) * 32'h85eb_ca77) ^ 32'h5a5a_0000;
    end
    return value;
  endfunction

  function automatic data_t golden_get(input line_t line);
    if (!golden.exists(line)) golden[line] = pattern(line);
    return golden[line];
  endfunction

  function automatic data_t hn_get(input line_t line);
    if (!hn_mem.exists(line)) hn_mem[line] = pattern(line);
    return hn_mem[line];
  endfunction

  // tag model: tags, state and lru as the tag unit would hold them
  adl_line_state_t                              tm_state    [NumSets] [       NumWays];
  logic            [TagWidth-1:0]               tm_tag      [NumSets] [       NumWays];
  logic            [ LruBits-1:0]               tm_lru      [NumSets];
  logic            [ NumWays-1:0][TagWidth-1:0] tm_held;
  int                                           tm_held_set;
  bit                                           tm_touched  [NumSets] [       NumWays];

  // data model
  logic            [ RowBits-1:0]               dm          [NumWays] [DataMacroWords];
  logic            [ RowBits-1:0]               dm_rdata;

  function automatic int tm_find(input line_t line);
    int set = int'(line_set(line));
    for (int w = 0; w < NumWays; w++) begin
      if ((tm_state[set][w].mesi != MesiI) && (tm_tag[set][w] == line_tag(line))) return w;
    end
    return -1;
  endfunction

  function automatic data_t dm_line(input int set, input int way);
    data_t value;
    for (int r = 0; r < RowsPerLine; r++) begin
      value[r*RowBits+:RowBits] = dm[way][set*RowsPerLine+r];
    end
    return value;
  endfunction

  // reference pseudo-lru: a set bit means the upper subtree is older
  function automatic int plru_victim(input logic [LruBits-1:0] lru);
    int node = 0;
    for (int level = 0; level < WayWidth; level++) begin
      node = 2 * node + 1 + (lru[node] ? 1 : 0);
    end
    return node - int'(LruBits);
  endfunction

  function automatic logic [LruBits-1:0] plru_touch(input logic [LruBits-1:0] lru, input int way);
    int node = 0;
    int dir;
    for (int level = WayWidth - 1; level >= 0; level--) begin
      dir       = (way >> level) & 1;
      lru[node] = (dir == 0);
      node      = 2 * node + 1 + dir;
    end
    return lru;
  endfunction

  // preload a line while the unit is idle; a W line also records the value the home
  // node keeps for it
  function automatic void preload(input line_t line, input int way, input adl_mesi_e mesi,
                                  input data_t value, input bit r = 1'b0, input bit w = 1'b0,
                                  input data_t old_value = '0);
    int set = int'(line_set(line));
    tm_tag[set][way]        = line_tag(line);
    tm_state[set][way].mesi = mesi;
    tm_state[set][way].r    = r;
    tm_state[set][way].w    = w;
    for (int row = 0; row < RowsPerLine; row++) begin
      dm[way][set*RowsPerLine+row] = value[row*RowBits+:RowBits];
    end
    golden[line] = value;
    if (mesi != MesiM) hn_mem[line] = value;
    if (w) begin
      hn_mem[line]      = old_value;
      tx_snapshot[line] = old_value;
    end
  endfunction

  function automatic bit any_marked();
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        if ((tm_state[s][w].mesi != MesiI) && (tm_state[s][w].r || tm_state[s][w].w)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int find_store(input int serial);
    foreach (store_buffer[i]) begin
      if (store_buffer[i].serial == serial) return i;
    end
    return -1;
  endfunction

  function automatic bit copy_at(input int set, input int way);
    foreach (wb_kind[l]) begin
      if ((wb_kind[l] == 2) && (int'(line_set(l)) == set) && (copy_way_of[l] == way)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // home node
  typedef struct {
    logic [MshrIdW-1:0] id;
    line_t              line;
    bit                 unique_req;
    int                 ready;
  } hn_read_t;

  hn_read_t  hn_reads         [      $];
  bit        hn_id_busy       [MshrNum];
  bit        hn_id_filled     [MshrNum];
  line_t     hn_id_line       [MshrNum];
  int        hn_id_req_cycle  [MshrNum];
  bit        hn_id_error      [MshrNum];
  adl_mesi_e hn_id_state      [MshrNum];
  int        hn_id_gen        [MshrNum];
  bit        hn_id_installed  [MshrNum];
  bit        hn_wb_req        [  WbNum];
  bit        hn_wb_dat        [  WbNum];
  line_t     hn_wb_line       [  WbNum];
  data_t     hn_wb_data       [  WbNum];
  int        hn_wb_ready      [  WbNum];
  int        hn_req_credits_q [      $];
  int        hn_dwb_credits_q [      $];
  int        hn_dsnp_credits_q[      $];
  int        hn_req_credits;
  int        hn_dwb_credits;
  int        hn_dsnp_credits;
  int        hn_fill_credits;
  int        hn_ack_credits;
  line_t     req_log          [      $];
  data_t     last_fill_data   [ line_t];
  bit        last_fill_error  [ line_t];
  bit        wb_expect        [ line_t];
  int        fill_count       [ line_t];
  bit        tx_mark          [ line_t];
  bit        error_lines      [ line_t];
  int        mark_cycle       [ line_t];
  int        r_cycle          [NumSets][NumWays];
  int        wb_id_of         [ line_t];

  // pipe model
  typedef struct {
    line_t                 line;
    logic [DwSelWidth-1:0] dw;
    logic [DwBytes-1:0]    mask;
    logic [DwBits-1:0]     data;
    bit                    tx;
  } load_t;

  typedef struct {
    line_t                  line;
    logic [RowSelWidth-1:0] row;
    logic [RowBytes-1:0]    mask;
    logic [RowBits-1:0]     data;
    bit                     waiting;
    int                     id;
    bit                     bound;
    int                     gen;
    bit                     tx;
    int                     serial;
  } store_t;

  load_t                      load_queue        [      $];
  store_t                     store_queue       [      $];
  store_t                     store_buffer      [      $];
  bit                         ld_busy           [LoadIds];
  load_t                      ld_info           [LoadIds];
  int                         ld_fill_gen       [LoadIds];
  int                         loads_out;
  int                         overlays_out;
  bit                         load_issued_last;
  bit                         block_load;
  bit                         block_drain;

  // snoop model
  adl_fab_dat_t               snp_beat;
  bit                         wb_reading;
  int                         wb_read_timer;
  line_t                      wb_read_line;
  data_t                      wb_read_data;

  // statistics
  int                         stat_loads;
  int                         stat_hits;
  int                         stat_stores;
  int                         stat_writebacks;
  int                         stat_errors;
  int                         stat_drops;
  int                         stat_upgrades;
  int                         stat_snoop_beats;
  int                         stat_wb_reads;
  int                         stat_fills;
  int                         stat_hold_cycles;
  bit                         ack_offered;
  logic         [MshrIdW-1:0] ack_offered_id;
  int                         stat_held_acks;
  int                         stat_free_acks;
  longint                     busy_sum_internal;
  longint                     busy_sum_fabric;
  int                         busy_samples;
  bit                         busy_measure;
  int                         fabric_out;
  int                         fill_cycle        [MshrNum];
  longint                     gap_sum;
  int                         gap_count;

  // transactions, clean copies and the signature
  int                         wb_kind           [ line_t];
  int                         copy_way_of       [ line_t];
  bit                         copy_sent         [ line_t];
  int                         copy_ambig        [ line_t];
  data_t                      tx_snapshot       [ line_t];
  int                         tx_cmd;
  int                         store_serial;
  int                         drain_serial;
  bit                         d1_sent;
  bit                         d1_expect_busy;
  bit                         clean_sent;
  line_t                      clean_line;
  int                         clean_way;
  bit                         abort_now;
  bit                         abort_block;
  bit                         expect_error_abort;
  bit                         marked_q1;
  bit                         marked_q2;
  bit                         hold_q1;
  bit                         hold_last;
  bit                         hold_prev;
  bit                         active_q1;
  logic       [SetWidth-1:0]  victim_set_q1;
  logic       [ NumWays-1:0]  busy_q1;
  logic       [ NumWays-1:0]  resv_q1;
  bit                         stale_q1;
  bit                         rw_expect;
  int                         rw_set;
  int                         rw_way;
  logic       [TagWidth-1:0]  rw_tag;
  int                         rw_deadline;
  bit                         abort_q1;
  bit                         snp_expect_valid;
  adl_fab_dat_t               snp_expect;
  int                         stat_aborts;
  int                         stat_capacity_aborts;
  int                         stat_error_aborts;
  int                         stat_capacity_requests;
  int                         stat_copies;
  int                         stat_copy_drops;
  int                         stat_clean_acks;
  int                         stat_wr_cleans;
  int                         stat_sig_inserts;
  int                         stat_busy_cycles;
  int                         stat_r_victims;
  int                         stat_held_loads;
  int                         stat_late_r_victims;
  int                         stat_lost_r;

  function automatic bit chance(input int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic void reset_world();
    for (int s = 0; s < NumSets; s++) begin
      tm_lru[s] = '0;
      for (int w = 0; w < NumWays; w++) begin
        tm_state[s][w] = '{mesi: MesiI, r: 1'b0, w: 1'b0};
        tm_tag[s][w]   = '0;
      end
    end
    tm_held_set = -1;
    hn_reads.delete();
    for (int m = 0; m < MshrNum; m++) begin
      hn_id_busy[m]      = 1'b0;
      hn_id_filled[m]    = 1'b0;
      hn_id_installed[m] = 1'b0;
    end
    for (int k = 0; k < WbNum; k++) begin
      hn_wb_req[k] = 1'b0;
      hn_wb_dat[k] = 1'b0;
    end
    hn_req_credits_q.delete();
    hn_dwb_credits_q.delete();
    hn_dsnp_credits_q.delete();
    for (int i = 0; i < hn_req_depth; i++) hn_req_credits_q.push_back(0);
    for (int i = 0; i < hn_dat_wb_depth; i++) hn_dwb_credits_q.push_back(0);
    for (int i = 0; i < hn_dat_snp_depth; i++) hn_dsnp_credits_q.push_back(0);
    hn_req_credits  = 0;
    hn_dwb_credits  = 0;
    hn_dsnp_credits = 0;
    hn_fill_credits = 0;
    hn_ack_credits  = 0;
    // the reset drops every dirty line, so the home node copy is the truth again
    golden.delete();
    foreach (hn_mem[l]) golden[l] = hn_mem[l];
    last_fill_data.delete();
    last_fill_error.delete();
    wb_expect.delete();
    fill_count.delete();
    tx_mark.delete();
    wb_id_of.delete();
    wb_kind.delete();
    copy_way_of.delete();
    copy_sent.delete();
    copy_ambig.delete();
    tx_snapshot.delete();
    load_queue.delete();
    store_queue.delete();
    store_buffer.delete();
    for (int i = 0; i < LoadIds; i++) ld_busy[i] = 1'b0;
    loads_out              = 0;
    overlays_out           = 0;
    load_issued_last       = 1'b0;
    drain_serial           = -1;
    block_load             = 1'b0;
    block_drain            = 1'b0;
    wb_reading             = 1'b0;
    ack_offered            = 1'b0;
    fabric_out             = 0;
    d1_sent                = 1'b0;
    clean_sent             = 1'b0;
    abort_now              = 1'b0;
    abort_block            = 1'b0;
    expect_error_abort     = 1'b0;
    marked_q1              = 1'b0;
    marked_q2              = 1'b0;
    hold_q1                = 1'b0;
    hold_last              = 1'b0;
    hold_prev              = 1'b0;
    active_q1              = 1'b0;
    victim_set_q1          = '0;
    busy_q1                = '0;
    resv_q1                = '0;
    stale_q1               = 1'b0;
    rw_expect              = 1'b0;
    mark_cycle.delete();
    error_lines.delete();
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) r_cycle[s][w] = -100;
    end
    abort_q1               = 1'b0;
    snp_expect_valid       = 1'b0;
    tx_cmd                 = 0;
    req_log.delete();
  endfunction

  // checks on the values seen during this cycle
  function automatic void check_cycle();
    int used;
    int ovl;
    bit stale;
    // loads presented this cycle are not yet counted by the unit
    used = loads_out - (fill_rsp_valid ? 1 : 0) - (ld_miss_valid ? 1 : 0);
    ovl  = overlays_out - ((fill_rsp_valid && (ld_info[fill_rsp.id].mask != '0)) ? 1 : 0) -
           ((ld_miss_valid && (ld_miss.overlay_mask != '0)) ? 1 : 0);
    if ((used >= int'(PoolNum)) && ld_miss_room1) fail("room1 with a full load-wait pool");
    if ((used >= int'(PoolNum) - 1) && ld_miss_room2) fail("room2 with one pool entry left");
    if ((ovl >= int'(OverlayNum)) && ld_miss_room1) fail("room1 with a full overlay table");
    if (ld_miss_room2 && !ld_miss_room1) fail("room2 without room1");

    // a clean copy caught by an abort is dropped or kept depending on a REQ still in flight
    if (!copy_ambig.exists(snp_miss_line) && (snp_wb_hit != wb_expect.exists(snp_miss_line))) begin
      fail($sformatf(
           "snp_wb_hit %0b for line %h, expected %0b",
           snp_wb_hit,
           snp_miss_line,
           wb_expect.exists(
               snp_miss_line
           )
           ));
    end
    if (snp_wb_hit && wb_id_of.exists(
            snp_miss_line
        ) && (int'(snp_wb_id) != wb_id_of[snp_miss_line])) begin
      fail("snp_wb_id does not name the write-back of the line");
    end
    for (int m = 0; m < MshrNum; m++) begin
      if (hn_id_busy[m] && (hn_id_line[m] == snp_miss_line) && !snp_mshr_hit) begin
        fail("snp_mshr_hit low for a line with a request in flight");
      end
    end
    if (wb_reading && snp_wb_rd_ready) begin
      if (snp_wb_rd_data != wb_read_data) fail("write-back entry read for a snoop");
    end
    if (victim_hold && dut.u_fill.choose_do) fail("victim chosen while victim choice is held");
    if (rw_expect && (cycle > rw_deadline)) fail("no second tag write for a mark missed by the install");
    if (rw_expect && comp_ack_valid && comp_ack_ready && hn_id_busy[comp_ack_id] &&
        (hn_id_line[comp_ack_id] == {rw_tag, SetWidth'(rw_set)})) begin
      fail("COMP_ACK before the second tag write of its line");
    end

    // capacity requests: a fill error under a live transactional store, or a fill whose
    // choosable ways all hold read- or write-set lines (in the cycle before)
    if (expect_error_abort && !capacity_abort) begin
      fail("fill error under a transactional store or a read-set copy raised no capacity abort");
    end
    if (capacity_abort && !expect_error_abort) begin
      if (!marked_q2) fail("capacity abort with no read- or write-set line");
      if (hold_q1) fail("capacity abort requested while victim choice was held");
      if (stale_q1) fail("capacity abort requested on busy ways of another set");
    end
    if (capacity_abort && expect_error_abort) stat_error_aborts++;
    if (capacity_abort && (!active_q1 || abort_q1)) begin
      fail("capacity abort requested outside a transaction or after its abort");
    end
    if (capacity_abort) stat_capacity_requests++;
    expect_error_abort = 1'b0;

    // COMP_ACK is a valid/ready handshake towards the snoop unit
    if (ack_offered && (!comp_ack_valid || comp_ack_id != ack_offered_id)) begin
      fail("COMP_ACK withdrawn or changed before it was taken");
    end
    ack_offered    = comp_ack_valid && !comp_ack_ready;
    ack_offered_id = comp_ack_id;

    // every read between REQ and COMP_ACK holds an allocated mshr
    used = 0;
    for (int m = 0; m < MshrNum; m++) used += int'(hn_id_busy[m]);
    if (int'(mshr_busy) < used || int'(mshr_busy) > int'(MshrNum)) begin
      fail($sformatf("mshr_busy %0d with %0d reads outstanding", mshr_busy, used));
    end
    if (int'(mshr_busy) != $countones(dut.u_mshr.valid_q)) fail("mshr_busy is not the mshr count");

    // an installed E grant is acknowledged only when no store is bound to it
    for (int m = 0; m < MshrNum; m++) begin
      if (hn_id_installed[m] && hn_id_state[m] != MesiS && !hn_id_error[m] && sb_mshr_wait[m]) begin
        stat_hold_cycles++;
        if (comp_ack_valid && int'(comp_ack_id) == m)
          fail("COMP_ACK of an E grant with stores bound");
      end
    end
    // a transactional store waiting on an mshr is a transactional waiter
    foreach (store_buffer[i]) begin
      if (store_buffer[i].tx && store_buffer[i].waiting && !tx_busy) begin
        fail($sformatf(
             "tx_busy low while a transactional store waits on mshr %0d", store_buffer[i].id));
      end
    end
    // The driven busy ways answer the set of the previous cycle. While the flag is
    // high, a new set must wait a cycle before a choice or a row write. A row write
    // leaves from a flop, so it is judged on the busy ways of the cycle before.
    stale = busy_any_drv && (victim_set != victim_set_q1);
    if (stale && dut.u_fill.choose_do) fail("victim chosen on busy ways of another set");
    if (fill_data_req && fill_data_we && busy_q1[fill_data_way]) fail("write to a busy way");
    if (stale_q1 && fill_data_req && fill_data_we) fail("row written on busy ways of another set");

    // the reservation names the way of the access, and a victim's way is held from the
    // cycle before its invalidation, so nothing writes a row that its copy has read
    if (fill_resv_ways != (fill_data_req ? NumWays'(1) << fill_data_way : '0)) begin
      fail("fill_resv_ways differs from the fill access");
    end
    if (victim_inval_valid && !dut.u_fill.error_inval && !fill_resv_ways[victim_inval_way]) begin
      fail("victim way not held in the cycle of its invalidation");
    end
    if (victim_inval_valid && !dut.u_fill.error_inval &&
        (tm_state[victim_inval_set][victim_inval_way].mesi inside {MesiE, MesiM}) &&
        !resv_q1[victim_inval_way]) begin
      fail("exclusive victim way not held from the cycle before its invalidation");
    end

    // outside victim_set the data port only reads the line of a clean copy
    if (fill_data_req && (fill_data_row[DataMacroAddrWidth-1:RowSelWidth] != victim_set)) begin
      if (fill_data_we || !copy_at(
              int'(fill_data_row[DataMacroAddrWidth-1:RowSelWidth]), int'(fill_data_way)
          )) begin
        fail("fill row outside victim_set");
      end
    end
    hold_q1       = victim_hold;
    active_q1     = tx_active;
    victim_set_q1 = victim_set;
    busy_q1       = busy_drv;
    resv_q1       = fill_resv_ways;
    stale_q1      = stale;
    abort_q1      = tx_abort;
  endfunction

  // home node receive side
  function automatic void hn_receive();
    int id;
    int kind;
    line_t line;
    line_t keys[$];
    abort_now   = tx_abort;
    abort_block = tx_abort;
    if (tx_abort) begin
      // the stores of the transaction vanish and later loads are plain
      stat_aborts++;
      if (capacity_abort) stat_capacity_aborts++;
      tx_mark.delete();
      for (int i = store_buffer.size() - 1; i >= 0; i--) begin
        if (store_buffer[i].tx) store_buffer.delete(i);
      end
      for (int i = store_queue.size() - 1; i >= 0; i--) begin
        if (store_queue[i].tx) store_queue.delete(i);
      end
      foreach (load_queue[i]) load_queue[i].tx = 1'b0;
      if (find_store(drain_serial) < 0) drain_serial = -1;
      clean_sent = 1'b0;
      // a clean copy is dropped unless its WR_CLEAN is already in the REQ register
      foreach (wb_kind[l]) begin
        if ((wb_kind[l] == 2) && !copy_sent[l]) copy_ambig[l] = cycle;
      end
    end

    if (req_valid) begin
      if (hn_req_credits == 0) fail("REQ without a credit");
      hn_req_credits--;
      hn_req_credits_q.push_back(cycle + int'($urandom_range(hn_credit_delay, 1)));
      case (req.op)
        ReqRdShared, ReqRdUnique: begin
          id = int'(req.id);
          if (id >= int'(MshrNum)) fail("read id outside the mshrs");
          if (!dut.u_mshr.req_sent_q[id]) fail("REQ not driven from the output register");
          if (hn_id_busy[id]) fail($sformatf("read id %0d reused before COMP_ACK", id));
          if (wb_expect.exists(req.addr)) fail("read sent while a write-back of the line waits");
          for (int m = 0; m < MshrNum; m++) begin
            if (hn_id_busy[m] && (hn_id_line[m] == req.addr)) fail("two reads for one line");
          end
          // A load sent before the last fill of the line belongs to an earlier mshr of the
          // line, which is freed only after that load is answered. An answer on offer at
          // fill_rsp counts as given.
          for (int i = 0; i < LoadIds; i++) begin
            if (fill_rsp_valid && (int'(fill_rsp.id) == i)) continue;
            if (ld_busy[i] && (ld_info[i].line == req.addr) && fill_count.exists(
                    req.addr
                ) && (ld_fill_gen[i] < fill_count[req.addr])) begin
              fail($sformatf(
                   "read for line %h while load %0d of its previous fill waits", req.addr, i));
            end
          end
          if ((tm_find(
                  req.addr
              ) >= 0) && !((req.op == ReqRdUnique) && (tm_state[line_set(
                  req.addr
              )][tm_find(
                  req.addr
              )].mesi == MesiS))) begin
            fail("read for a line the cache holds");
          end
          hn_id_busy[id]      = 1'b1;
          hn_id_filled[id]    = 1'b0;
          hn_id_line[id]      = req.addr;
          hn_id_req_cycle[id] = cycle;
          if (busy_measure) begin
            gap_sum += longint'(cycle) - longint'(fill_cycle[id]);
            gap_count++;
          end
          fabric_out++;
          req_log.push_back(req.addr);
          hn_reads.push_back(
              '{id: MshrIdW'(id), line: req.addr, unique_req: req.op == ReqRdUnique,
              ready: cycle + hn_latency + int'($urandom_range(hn_latency_jitter, 0))});
        end
        ReqWrBack, ReqWrClean: begin
          id = int'(req.id);
          if (id >= int'(WbNum)) fail("write-back id outside the buffer");
          if (!dut.u_wb.req_q[id]) fail("write-back REQ not driven from the output register");
          if (hn_wb_req[id]) fail("write-back id reused before WB_ACK");
          if (!wb_expect.exists(req.addr)) fail("write-back REQ for a line with no entry");
          kind = wb_kind[req.addr];
          if ((req.op == ReqWrBack) != (kind == 0)) begin
            fail($sformatf("write-back of kind %0d sent as %s", kind, req.op.name()));
          end
          if (kind == 2) copy_sent[req.addr] = 1'b1;
          if (req.op == ReqWrClean) stat_wr_cleans++;
          hn_wb_req[id]      = 1'b1;
          hn_wb_line[id]     = req.addr;
          wb_id_of[req.addr] = id;
          stat_writebacks++;
        end
        default: fail("unknown REQ");
      endcase
    end

    // copies caught by an abort one cycle ago: no WR_CLEAN now means dropped
    foreach (copy_ambig[l]) keys.push_back(l);
    foreach (keys[i]) begin
      if (copy_ambig[keys[i]] < cycle) begin
        if (!copy_sent[keys[i]]) begin
          wb_expect.delete(keys[i]);
          wb_kind.delete(keys[i]);
          copy_way_of.delete(keys[i]);
          copy_sent.delete(keys[i]);
          stat_copy_drops++;
        end
        copy_ambig.delete(keys[i]);
      end
    end

    // snoop beats leave from the DAT register in the cycle after they were taken
    if (dat_valid) begin
      if (dat.op == DatWriteBack) begin
        id = int'(dat.id);
        if (snp_expect_valid) fail("write-back beat sent ahead of an accepted snoop beat");
        if (!dut.u_wb.dat_q[id]) fail("write-back beat not driven from the output register");
        if (hn_dwb_credits == 0) fail("write-back data without a credit");
        hn_dwb_credits--;
        hn_dwb_credits_q.push_back(cycle + int'($urandom_range(hn_credit_delay, 1)));
        if (!hn_wb_req[id]) fail("write-back data before its REQ");
        if (hn_wb_dat[id]) fail("second data beat for a write-back");
        if (dat.data != golden_get(hn_wb_line[id])) fail("write-back data differs from the line");
        hn_wb_dat[id]   = 1'b1;
        hn_wb_data[id]  = dat.data;
        hn_wb_ready[id] = cycle + int'($urandom_range(hn_ack_delay, 1));
      end else begin
        if (hn_dsnp_credits == 0) fail("snoop data without a credit");
        hn_dsnp_credits--;
        hn_dsnp_credits_q.push_back(cycle + int'($urandom_range(hn_credit_delay, 1)));
        if (!snp_expect_valid || (dat != snp_expect)) fail("snoop beat mismatch");
        stat_snoop_beats++;
      end
    end else if (snp_expect_valid) begin
      fail("accepted snoop beat not sent");
    end
    snp_expect_valid = snp_dat_valid && snp_dat_ready;
    snp_expect       = snp_dat;

    if (comp_ack_valid && comp_ack_ready) begin
      id = int'(comp_ack_id);
      if (!hn_id_filled[id]) fail("COMP_ACK without a fill");
      if (!hn_id_error[id] && !hn_id_installed[id]) fail("COMP_ACK before the install");
      // every store that joined this read must be in the line once it was granted E
      if (!hn_id_error[id] && hn_id_state[id] != MesiS) begin
        foreach (store_buffer[i]) begin
          if (store_buffer[i].id == id && store_buffer[i].gen == hn_id_gen[id] &&
              (store_buffer[i].waiting || store_buffer[i].bound)) begin
            fail($sformatf("COMP_ACK %0d sent before a store of its E fill was written", id));
          end
        end
        stat_held_acks++;
      end else begin
        stat_free_acks++;
      end
      hn_id_busy[id]      = 1'b0;
      hn_id_filled[id]    = 1'b0;
      hn_id_installed[id] = 1'b0;
      hn_id_gen[id]++;
    end

    // the WB_ACK of a clean copy turns the line from M to E in the same cycle
    if (ack_valid) begin
      id   = int'(ack.id);
      line = hn_wb_line[id];
      kind = wb_kind.exists(line) ? wb_kind[line] : -1;
      if (clean_ack_valid != (kind == 2)) fail("clean_ack_valid does not follow a clean-copy WB_ACK");
      if (kind == 2) begin
        if ((int'(clean_ack_set) != int'(line_set(line))) ||
            (int'(clean_ack_way) != copy_way_of[line])) begin
          fail("clean acknowledge names another line");
        end
        if (tm_state[clean_ack_set][clean_ack_way].mesi == MesiM) begin
          tm_state[clean_ack_set][clean_ack_way].mesi = MesiE;
        end
        stat_clean_acks++;
      end
      wb_expect.delete(line);
      wb_id_of.delete(line);
      wb_kind.delete(line);
      copy_way_of.delete(line);
      copy_sent.delete(line);
      hn_wb_req[id] = 1'b0;
      hn_wb_dat[id] = 1'b0;
    end else if (clean_ack_valid) begin
      fail("clean acknowledge without a WB_ACK");
    end

    if (fill_credit) hn_fill_credits++;
    if (ack_credit) hn_ack_credits++;
    if (hn_fill_credits > int'(Cfg.FillBufferEntries)) fail("fill credits above depth");
    if (hn_ack_credits > int'(WbNum)) fail("ack credits above depth");
    if (!link_up && (fill_credit || ack_credit)) fail("credit before link up");
    if (!link_up && (req_valid || dat_valid)) fail("message before link up");
  endfunction

  // pipe receive side
  function automatic void pipe_receive();
    load_t info;
    data_t line_value;
    logic [DwBits-1:0] expect_data;
    bit had_tx_store;
    int slot;
    if (fill_rsp_valid && fill_rsp_ready) begin
      if (!ld_busy[fill_rsp.id]) fail($sformatf("answer for idle load id %0d", fill_rsp.id));
      info = ld_info[fill_rsp.id];
      if (!last_fill_data.exists(info.line)) fail("answer before any fill of the line");
      if (fill_rsp.error != last_fill_error[info.line]) fail("answer error flag");
      if (!fill_rsp.error) begin
        line_value  = last_fill_data[info.line];
        expect_data = line_value[info.dw*DwBits+:DwBits];
        for (int b = 0; b < DwBytes; b++) begin
          if (info.mask[b]) expect_data[b*8+:8] = info.data[b*8+:8];
        end
        if (fill_rsp.data != expect_data) begin
          fail($sformatf("load %0d data %h, expected %h", fill_rsp.id, fill_rsp.data, expect_data));
        end
      end else begin
        stat_errors++;
      end
      ld_busy[fill_rsp.id] = 1'b0;
      loads_out--;
      if (info.mask != '0) overlays_out--;
    end

    // a d1 line with an unacknowledged write-back entry cancels the drain
    if (d1_sent) begin
      if (dr_clean_busy != d1_expect_busy) begin
        fail($sformatf("dr_clean_busy %0b, expected %0b", dr_clean_busy, d1_expect_busy));
      end
      if (d1_expect_busy) stat_busy_cycles++;
      d1_sent = 1'b0;
    end

    // a clean copy taken in an abort cycle is dropped with the abort
    if (clean_sent) begin
      if (dr_clean_ready && !abort_now) begin
        wb_expect[clean_line]   = 1'b1;
        wb_kind[clean_line]     = 2;
        copy_way_of[clean_line] = clean_way;
        copy_sent[clean_line]   = 1'b0;
        stat_copies++;
      end
      clean_sent = 1'b0;
    end

    // a drain that joins in the install cycle is released by that completion below
    slot = find_store(drain_serial);
    if (dr_miss_valid && (slot >= 0)) begin
      if (dr_miss_ready) begin
        if (mshr_done_valid && (mshr_done_id == dr_miss_id) && mshr_done_error) begin
          fail("drain joined an mshr that fails in the same cycle");
        end
        store_buffer[slot].waiting = 1'b1;
        store_buffer[slot].bound   = 1'b1;
        store_buffer[slot].id      = int'(dr_miss_id);
        store_buffer[slot].gen     = hn_id_gen[dr_miss_id];
        if (dr_miss.upgrade) stat_upgrades++;
      end else begin
        store_buffer[slot].bound = 1'b0;
      end
    end
    drain_serial = -1;

    if (mshr_done_valid) begin
      if (mshr_done_error != hn_id_error[mshr_done_id]) fail("mshr_done error flag");
      if (fill_error_event != mshr_done_error) fail("fill_error_event");
      had_tx_store = 1'b0;
      for (int i = store_buffer.size() - 1; i >= 0; i--) begin
        if (store_buffer[i].waiting && (store_buffer[i].id == int'(mshr_done_id))) begin
          had_tx_store |= store_buffer[i].tx;
          if (mshr_done_error) begin
            store_buffer.delete(i);
            stat_drops++;
          end else begin
            store_buffer[i].waiting = 1'b0;
          end
        end
      end
      if (mshr_done_error && had_tx_store) expect_error_abort = 1'b1;
    end else if (fill_error_event) begin
      fail("event without mshr_done");
    end

  endfunction

  // tag and data models take the requests of this cycle
  function automatic void model_update();
    int set;
    int way;
    int id;
    bit error_drop;
    bit late_r;
    bit expect_r;
    line_t victim_line;
    adl_line_state_t victim_state;
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) tm_touched[s][w] = 1'b0;
    end
    block_load  = 1'b0;
    block_drain = 1'b0;
    // the registered decisions of the last cycle saw the hold of that cycle
    hold_prev   = hold_last;
    hold_last   = victim_hold;

    // Victims never hold W, nor R in the base build, nor an unacknowledged clean copy.
    // The same port drops the S copy of an errored upgrade, which may hold R. Losing R
    // that way aborts the transaction, unless the commit or an abort takes the cycle.
    if (victim_inval_valid) begin
      set          = int'(victim_inval_set);
      way          = int'(victim_inval_way);
      victim_line  = {tm_tag[set][way], victim_inval_set};
      victim_state = tm_state[set][way];
      error_drop   = 1'b0;
      for (int m = 0; m < MshrNum; m++) begin
        error_drop |= error_lines.exists(victim_line);
        error_drop |= hn_id_busy[m] && hn_id_filled[m] && hn_id_error[m] &&
                      (hn_id_line[m] == victim_line);
      end
      if (victim_state.mesi == MesiI) fail("invalidate of an invalid way");
      if (error_drop) error_lines.delete(victim_line);
      // R taken in the judging cycle is too late to give the victim up and aborts
      late_r = !error_drop && victim_state.r && (r_cycle[set][way] >= cycle - 1);
      if (late_r && tx_active && !victim_hold && !abort_now) begin
        expect_error_abort = 1'b1;
        stat_late_r_victims++;
      end
      if (!error_drop) begin
        if (victim_state.w) fail("a write-set line was chosen as a victim");
        if (victim_state.r && !SigEnable && !late_r) fail("a read-set line was evicted in the base build");
        if (copy_at(set, way)) fail("a line with an unacknowledged clean copy was evicted");
        if (victim_state.r) stat_r_victims++;
      end else if (victim_state.r && tx_active && !victim_hold && !abort_now) begin
        expect_error_abort = 1'b1;
      end
      if (sig_insert_valid != (SigEnable && !error_drop && victim_state.r && !late_r && !hold_prev)) begin
        fail("signature insert does not match the eviction of a read-set line");
      end
      if (sig_insert_valid) begin
        if (sig_insert_line != victim_line) fail("signature insert names another line");
        stat_sig_inserts++;
      end
      if (victim_state.mesi == MesiM) begin
        if (wb_expect.exists(victim_line)) fail("second write-back entry for one line");
        wb_expect[victim_line] = 1'b1;
        wb_kind[victim_line]   = (SigEnable && victim_state.r) ? 1 : 0;
      end
      tm_state[set][way]   = '{mesi: MesiI, r: 1'b0, w: 1'b0};
      tm_touched[set][way] = 1'b1;
    end else if (sig_insert_valid) begin
      fail("signature insert without an eviction");
    end

    if (fill_data_req && fill_data_gnt) begin
      if (fill_data_we) begin
        dm[fill_data_way][fill_data_row] = fill_data_wdata;
        if (tm_state[fill_data_row[DataMacroAddrWidth-1:RowSelWidth]][fill_data_way].mesi inside
            {MesiE, MesiM}) begin
          fail("fill row written into a valid exclusive line");
        end
      end else begin
        dm_rdata = dm[fill_data_way][fill_data_row];
      end
    end

    if (mshr_done_valid && !mshr_done_error && !(fill_tag_wr_req && fill_tag_wr_gnt)) begin
      fail("completion without an install");
    end

    if (fill_tag_rd_req && fill_tag_rd_gnt) begin
      set = int'(fill_tag_rd_set);
      for (int w = 0; w < NumWays; w++) tm_held[w] = tm_tag[set][w];
      tm_held_set = set;
      block_drain = 1'b1;
    end

    // R is set by a transactional load that joined and kept its mark, or kept from the
    // S copy an upgrade overwrites, and never in an abort cycle
    // the second write of an install that missed a mark sets R on the same line
    if (rw_expect && fill_tag_wr_req && fill_tag_wr_gnt) begin
      if ((int'(fill_tag_wr_set) != rw_set) || (int'(fill_tag_wr_way) != rw_way) ||
          (fill_tag_wr_tag != rw_tag) || !fill_tag_wr_r) begin
        fail("tag write other than the R rewrite of the last install");
      end
      if (tm_held_set != rw_set) fail("second tag write without a read of its set");
      tm_held_set = -1;
      if (!abort_now) tm_state[rw_set][rw_way].r = 1'b1;
      rw_expect = 1'b0;
      stat_lost_r++;
    end else if (fill_tag_wr_req && fill_tag_wr_gnt) begin
      set = int'(fill_tag_wr_set);
      way = int'(fill_tag_wr_way);
      if (tm_held_set != set) fail("tag write without a read of its set");
      tm_held_set = -1;
      if ((tm_state[set][way].mesi != MesiI) && (tm_tag[set][way] != fill_tag_wr_tag)) begin
        fail("install over another valid line");
      end
      for (int w = 0; w < NumWays; w++) begin
        if ((w != way) && (tm_state[set][w].mesi != MesiI) && (tm_tag[set][w] == fill_tag_wr_tag)) begin
          fail("line installed twice in a set");
        end
      end
      // The R bit was taken in the cycle before the write, so a mark or a touch of the S
      // copy from the last cycle is missing and comes with a second write of the row.
      begin
        line_t key;
        bit    early;
        bit    late;
        key   = {fill_tag_wr_tag, fill_tag_wr_set};
        early = (tx_mark.exists(key) && (mark_cycle[key] < cycle - 1)) ||
                ((tm_state[set][way].mesi != MesiI) && tm_state[set][way].r &&
                 (r_cycle[set][way] < cycle - 1));
        late  = (tx_mark.exists(key) && (mark_cycle[key] >= cycle - 1)) ||
                ((tm_state[set][way].mesi != MesiI) && tm_state[set][way].r &&
                 (r_cycle[set][way] >= cycle - 1));
        expect_r = early && !hold_prev;
        if (!abort_now && (fill_tag_wr_r != expect_r)) begin
          fail($sformatf("r bit of the install is %0b, expected %0b", fill_tag_wr_r, expect_r));
        end
        if (!abort_now && !victim_hold && !fill_tag_wr_r && (early || late)) begin
          rw_expect   = 1'b1;
          rw_set      = set;
          rw_way      = way;
          rw_tag      = fill_tag_wr_tag;
          rw_deadline = cycle + 40;
        end
      end
      tx_mark.delete({fill_tag_wr_tag, fill_tag_wr_set});
      id = -1;
      for (int m = 0; m < MshrNum; m++) begin
        if (hn_id_busy[m] && hn_id_filled[m] && hn_id_line[m] == {fill_tag_wr_tag, fill_tag_wr_set}) begin
          id = m;
        end
      end
      if (id < 0) begin
        fail("install without a fill");
      end else if (!mshr_done_valid || int'(mshr_done_id) != id || mshr_done_error) begin
        fail("no completion in the install cycle");
      end else begin
        hn_id_installed[id] = 1'b1;
        if (fill_tag_wr_state != hn_id_state[id]) fail("install state differs from the grant");
      end
      tm_tag[set][way]     = fill_tag_wr_tag;
      tm_state[set][way]   = '{mesi: fill_tag_wr_state, r: fill_tag_wr_r, w: 1'b0};
      tm_lru[set]          = plru_touch(tm_lru[set], way);
      tm_touched[set][way] = 1'b1;
      block_load           = 1'b1;
      block_drain          = 1'b1;
      stat_fills++;
    end

    // the abort edge: W lines become invalid and return to the value the home node holds,
    // and R and W clear
    if (abort_now) begin
      for (int s = 0; s < NumSets; s++) begin
        for (int w = 0; w < NumWays; w++) begin
          if ((tm_state[s][w].mesi != MesiI) && tm_state[s][w].w) begin
            victim_line = {tm_tag[s][w], SetWidth'(s)};
            if (!tx_snapshot.exists(victim_line)) fail("write-set line without a snapshot");
            if (hn_get(victim_line) != tx_snapshot[victim_line]) begin
              fail($sformatf("home node lost the value of line %h from before the transaction",
                             victim_line));
            end
            golden[victim_line] = tx_snapshot[victim_line];
            tm_state[s][w].mesi = MesiI;
            tm_touched[s][w]    = 1'b1;
          end
          tm_state[s][w].r = 1'b0;
          tm_state[s][w].w = 1'b0;
        end
      end
      tx_snapshot.delete();
    end
    // an abort or a commit cycle drops a second write still waiting for its grant
    if (abort_now || victim_hold) rw_expect = 1'b0;
  endfunction

  // home node send side
  function automatic void hn_send();
    int pick;
    int id;
    data_t value;
    fill_valid     <= 1'b0;
    ack_valid      <= 1'b0;
    req_credit     <= 1'b0;
    dat_wb_credit  <= 1'b0;
    dat_snp_credit <= 1'b0;

    pick = -1;
    if (hn_fill_credits > 0) begin
      foreach (hn_reads[i]) begin
        if ((pick < 0) && (hn_reads[i].ready <= cycle)) pick = i;
      end
    end
    if (pick >= 0) begin
      id    = int'(hn_reads[pick].id);
      value = hn_get(hn_reads[pick].line);
      if (value != golden_get(hn_reads[pick].line)) fail("home node copy is stale at fill time");
      hn_fill_credits--;
      hn_id_filled[id] = 1'b1;
      hn_id_error[id]  = chance(hn_error_pct);
      fill_cycle[id]   = cycle + 1;
      fill_valid <= 1'b1;
      fill.id    <= TxnIdWidth'(id);
      hn_id_state[id] = (hn_reads[pick].unique_req || !chance(hn_shared_pct)) ? MesiE : MesiS;
      fill.state <= hn_id_state[id];
      fill.error <= hn_id_error[id];
      fill.data  <= value;
      last_fill_data[hn_reads[pick].line]  = value;
      last_fill_error[hn_reads[pick].line] = hn_id_error[id];
      // the S copy of an errored upgrade is dropped a cycle after its install, which may
      // follow the free of its mshr
      if (hn_id_error[id]) error_lines[hn_reads[pick].line] = 1'b1;
      else error_lines.delete(hn_reads[pick].line);
      if (!fill_count.exists(hn_reads[pick].line)) fill_count[hn_reads[pick].line] = 0;
      fill_count[hn_reads[pick].line]++;
      fabric_out--;
      hn_reads.delete(pick);
    end

    if ((hn_ack_credits > 0) && !hn_hold_acks) begin
      pick = -1;
      for (int k = 0; k < WbNum; k++) begin
        if ((pick < 0) && hn_wb_req[k] && hn_wb_dat[k] && (hn_wb_ready[k] <= cycle)) pick = k;
      end
      if (pick >= 0) begin
        hn_ack_credits--;
        hn_mem[hn_wb_line[pick]] = hn_wb_data[pick];
        hn_wb_ready[pick] = 32'h7fff_ffff;
        ack_valid <= 1'b1;
        ack.id    <= TxnIdWidth'(pick);
      end
    end

    if (link_up) begin
      if ((hn_req_credits_q.size() > 0) && !hn_hold_reqs && (hn_req_credits_q[0] <= cycle)) begin
        void'(hn_req_credits_q.pop_front());
        hn_req_credits++;
        req_credit <= 1'b1;
      end
      if ((hn_dwb_credits_q.size() > 0) && (hn_dwb_credits_q[0] <= cycle)) begin
        void'(hn_dwb_credits_q.pop_front());
        hn_dwb_credits++;
        dat_wb_credit <= 1'b1;
      end
      if ((hn_dsnp_credits_q.size() > 0) && (hn_dsnp_credits_q[0] <= cycle)) begin
        void'(hn_dsnp_credits_q.pop_front());
        hn_dsnp_credits++;
        dat_snp_credit <= 1'b1;
      end
    end
  endfunction

  // pipe send side: loads and drains see the state of the next cycle
  function automatic void pipe_send();
    load_t info;
    store_t entry;
    int    way;
    int    id;
    int    set;
    int    row;
    int    slot;
    bit    can_load;
    data_t value;
    ld_miss_valid  <= 1'b0;
    dr_miss_valid  <= 1'b0;
    dr_d1_valid    <= 1'b0;
    dr_d1_tx       <= 1'b0;
    dr_clean_valid <= 1'b0;

    while ((store_queue.size() > 0) && (store_buffer.size() < StoreSlots)) begin
      store_buffer.push_back(store_queue.pop_front());
    end

    can_load = !block_load && (load_issued_last ? ld_miss_room2 : ld_miss_room1);
    load_issued_last = 1'b0;
    if ((load_queue.size() > 0) && can_load) begin
      info = load_queue[0];
      way  = tm_find(info.line);
      // the fill engine's access holds the macro of its way, so a hit there waits
      // rb_force stands for a load served from the row buffer, which needs no macro
      if ((way >= 0) && fill_resv_ways[way] && !rb_force) begin
        stat_held_loads++;
      end else if (way >= 0) begin
        void'(load_queue.pop_front());
        value = dm_line(int'(line_set(info.line)), way);
        if (value != golden_get(info.line)) fail($sformatf("hit data of line %h", info.line));
        tm_lru[line_set(info.line)] = plru_touch(tm_lru[line_set(info.line)], way);
        if (info.tx && !tm_state[line_set(info.line)][way].r) begin
          tm_state[line_set(info.line)][way].r = 1'b1;
          r_cycle[line_set(info.line)][way]    = cycle;
        end
        stat_hits++;
      end else begin
        id = -1;
        for (int i = 0; i < LoadIds; i++) begin
          if ((id < 0) && !ld_busy[i]) id = i;
        end
        if (id >= 0) begin
          void'(load_queue.pop_front());
          ld_busy[id] = 1'b1;
          ld_info[id] = info;
          ld_fill_gen[id] = fill_count.exists(info.line) ? fill_count[info.line] : 0;
          loads_out++;
          if (info.mask != '0) overlays_out++;
          if (info.tx) begin
            if (!tx_mark.exists(info.line)) mark_cycle[info.line] = cycle;
            tx_mark[info.line] = 1'b1;
          end
          load_issued_last = 1'b1;
          ld_miss_valid        <= 1'b1;
          ld_miss.id           <= LoadIdWidth'(id);
          ld_miss.line         <= info.line;
          ld_miss.dw           <= info.dw;
          ld_miss.be           <= 8'hff;
          ld_miss.tx           <= info.tx;
          ld_miss.overlay_mask <= info.mask;
          ld_miss.overlay_data <= info.data;
          stat_loads++;
        end
      end
    end

    // a random entry that is not waiting, so one that keeps being turned away does not
    // block the others; no drain follows an abort edge directly
    slot = -1;
    if (!block_drain && !abort_block && chance(drain_pct)) begin
      int candidates[$];
      foreach (store_buffer[i]) begin
        if (!store_buffer[i].waiting) candidates.push_back(i);
      end
      if (candidates.size() > 0) slot = candidates[$urandom_range(candidates.size()-1, 0)];
    end
    if (slot >= 0) begin
      entry = store_buffer[slot];
      set   = int'(line_set(entry.line));
      way   = tm_find(entry.line);
      if (!((way >= 0) && (tm_touched[set][way] || fill_resv_ways[way]))) begin
        dr_d1_valid <= 1'b1;
        dr_d1_line  <= entry.line;
        dr_d1_tx    <= entry.tx;
        d1_sent        = 1'b1;
        d1_expect_busy = wb_expect.exists(entry.line);
        if (d1_expect_busy) begin
          store_buffer[slot].bound = 1'b0;
        end else if ((way >= 0) && (tm_state[set][way].mesi == MesiM) && entry.tx &&
                     !tm_state[set][way].w) begin
          // a transactional store to a dirty line first asks for a clean copy
          dr_clean_valid <= 1'b1;
          dr_clean_line  <= entry.line;
          dr_clean_way   <= WayWidth'(way);
          clean_sent = 1'b1;
          clean_line = entry.line;
          clean_way  = way;
          store_buffer[slot].bound = 1'b0;
        end else if ((way >= 0) && (tm_state[set][way].mesi inside {MesiE, MesiM})) begin
          row   = set * RowsPerLine + int'(entry.row);
          value = golden_get(entry.line);
          if (entry.tx && !tx_snapshot.exists(entry.line)) tx_snapshot[entry.line] = value;
          for (int b = 0; b < RowBytes; b++) begin
            if (entry.mask[b]) begin
              dm[way][row][b*8+:8] = entry.data[b*8+:8];
              value[int'(entry.row)*RowBits+b*8+:8] = entry.data[b*8+:8];
            end
          end
          golden[entry.line] = value;
          tm_state[set][way].mesi = MesiM;
          if (entry.tx) tm_state[set][way].w = 1'b1;
          tm_lru[set] = plru_touch(tm_lru[set], way);
          store_buffer.delete(slot);
          stat_stores++;
        end else begin
          drain_serial = entry.serial;
          dr_miss_valid   <= 1'b1;
          dr_miss.line    <= entry.line;
          dr_miss.upgrade <= way >= 0;
          dr_miss.way     <= (way >= 0) ? WayWidth'(way) : '0;
          dr_miss.tx      <= entry.tx;
        end
      end
    end
  endfunction

  // snoop side stimulus
  function automatic void snoop_send();
    line_t lines[$];
    int k;
    if (snp_dat_valid && snp_dat_ready) snp_dat_valid <= 1'b0;
    if ((!snp_dat_valid || snp_dat_ready) && chance(snp_dat_pct)) begin
      snp_beat.op   = DatSnoop;
      snp_beat.id   = TxnIdWidth'($urandom_range(15, 0));
      snp_beat.data = {16{$urandom()}};
      snp_dat_valid <= 1'b1;
      snp_dat       <= snp_beat;
    end

    snp_miss_valid <= chance(50);
    foreach (wb_expect[l]) lines.push_back(l);
    if ((lines.size() > 0) && chance(60)) begin
      snp_miss_line <= lines[$urandom_range(lines.size()-1, 0)];
    end else begin
      snp_miss_line <= {32'($urandom()), 6'($urandom())};
    end

    if (wb_reading) begin
      wb_read_timer--;
      if (wb_read_timer <= 0 && snp_wb_rd_ready) begin
        wb_reading = 1'b0;
        snp_wb_hold <= '0;
        stat_wb_reads++;
      end
    end else if (chance(wb_read_pct)) begin
      k = -1;
      for (int i = 0; i < WbNum; i++) begin
        if ((k < 0) && hn_wb_req[i] && wb_expect.exists(hn_wb_line[i])) k = i;
      end
      if (k >= 0) begin
        wb_reading    = 1'b1;
        wb_read_timer = int'($urandom_range(12, 2));
        wb_read_line  = hn_wb_line[k];
        wb_read_data  = golden_get(hn_wb_line[k]);
        snp_wb_rd_id <= WbIdW'(k);
        snp_wb_hold  <= WbNum'(1) << k;
      end
    end
  endfunction

  function automatic void randomize_grants();
    tag_rd_free <= chance(tag_gnt_pct);
    tag_wr_free <= !tag_wr_block && chance(tag_gnt_pct);
    // the snoop reads the way of the next fill access as often as it refused the grant
    begin
      bit collide;
      collide = dut.u_fill.port_req_d && !chance(data_gnt_pct);
      snp_rd_drv  <= collide || chance(10);
      snp_way_drv <= collide ? dut.u_fill.port_way_d : WayWidth'($urandom_range(NumWays - 1, 0));
    end
    comp_ack_ready <= chance(comp_ack_pct);
    fill_rsp_ready <= chance(fill_rsp_pct);
    begin
      logic [NumWays-1:0] busy_next;
      busy_next = busy_force | (chance(
          busy_pct
      ) ? (NumWays'(1) << $urandom_range(
          NumWays - 1, 0
      )) : '0);
      busy_drv <= busy_next;
      // the flag may be high with no busy way here, never low with one
      busy_any_drv <= busy_next != '0 || chance(busy_pct);
    end
    victim_hold <= hold_force || chance(hold_pct);
  endfunction

  function automatic void drive_models();
    for (int s = 0; s < NumSets; s++) begin
      lru_drv[s] <= tm_lru[s];
      for (int w = 0; w < NumWays; w++) line_state_drv[s][w] <= tm_state[s][w];
    end
    held_drv  <= tm_held;
    rdata_drv <= dm_rdata;
    begin
      logic [MshrNum-1:0] wait_now;
      wait_now = wait_force;
      foreach (store_buffer[i]) begin
        if (store_buffer[i].bound) wait_now[store_buffer[i].id] = 1'b1;
      end
      sb_mshr_wait <= wait_now;
    end
  endfunction

  function automatic void measure();
    int internal;
    if (!busy_measure) return;
    internal = int'(mshr_busy);
    busy_sum_internal += longint'(internal);
    busy_sum_fabric += longint'(fabric_out);
    busy_samples++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_world();
      fill_valid     <= 1'b0;
      ack_valid      <= 1'b0;
      req_credit     <= 1'b0;
      dat_wb_credit  <= 1'b0;
      dat_snp_credit <= 1'b0;
      ld_miss_valid  <= 1'b0;
      dr_miss_valid  <= 1'b0;
      dr_d1_valid    <= 1'b0;
      dr_d1_tx       <= 1'b0;
      dr_clean_valid <= 1'b0;
      snp_dat_valid  <= 1'b0;
      snp_wb_hold    <= '0;
      tag_rd_free    <= 1'b0;
      tag_wr_free    <= 1'b0;
      snp_rd_drv     <= 1'b0;
      snp_way_drv    <= '0;
      comp_ack_ready <= 1'b0;
      fill_rsp_ready <= 1'b0;
      busy_drv       <= '0;
      busy_any_drv   <= 1'b0;
      victim_hold    <= 1'b0;
      sb_mshr_wait   <= '0;
      tx_active      <= 1'b0;
      drive_models();
    end else begin
      cycle++;
      check_cycle();
      measure();
      hn_receive();
      pipe_receive();
      model_update();
      hn_send();
      pipe_send();
      snoop_send();
      randomize_grants();
      drive_models();
      // transaction state, as adl_txc would hold it: an abort ends the transaction, and a
      // commit clears R and W
      if (abort_now) begin
        tx_active <= 1'b0;
      end else if (tx_cmd == 1) begin
        tx_active <= 1'b1;
      end else if (tx_cmd == 2) begin
        tx_active <= 1'b0;
        for (int s = 0; s < NumSets; s++) begin
          for (int w = 0; w < NumWays; w++) begin
            tm_state[s][w].r = 1'b0;
            tm_state[s][w].w = 1'b0;
          end
        end
        tx_snapshot.delete();
        drive_models();
      end
      tx_cmd    = 0;
      marked_q2 = marked_q1;
      marked_q1 = any_marked();
    end
  end

  // test helpers
  function automatic line_t make_line(input int tag, input int set);
    return {TagWidth'(tag), SetWidth'(set)};
  endfunction

  function automatic void push_load(input line_t line, input int dw, input logic [7:0] mask,
                                    input bit tx = 1'b0);
    load_t info;
    info.line = line;
    info.dw   = DwSelWidth'(dw);
    info.mask = mask;
    info.data = {$urandom(), $urandom()};
    info.tx   = tx;
    load_queue.push_back(info);
  endfunction

  function automatic void push_store(input line_t line, input int row, input bit tx = 1'b0);
    store_t info;
    info.line    = line;
    info.row     = RowSelWidth'(row);
    info.mask    = 16'($urandom()) | 16'h1;
    info.data    = {$urandom(), $urandom(), $urandom(), $urandom()};
    info.waiting = 1'b0;
    info.id      = 0;
    info.bound   = 1'b0;
    info.gen     = 0;
    info.tx      = tx;
    info.serial  = store_serial++;
    store_queue.push_back(info);
  endfunction

  function automatic bit idle();
    bit busy;
    busy = (load_queue.size() > 0) || (store_queue.size() > 0) || (store_buffer.size() > 0) ||
           (loads_out > 0) || (hn_reads.size() > 0) || fill_rsp_valid || wb_reading;
    for (int m = 0; m < MshrNum; m++) busy |= hn_id_busy[m];
    for (int k = 0; k < WbNum; k++) busy |= hn_wb_req[k];
    busy |= (dut.u_mshr.valid_q != '0) || (dut.u_wb.valid_q != '0);
    return !busy;
  endfunction

  task automatic wait_idle(input int limit, input string name);
    int start = cycle;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - start > limit) fail($sformatf("%s did not finish (watchdog)", name));
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic default_knobs();
    hn_latency        = 12;
    hn_latency_jitter = 6;
    hn_error_pct      = 0;
    hn_shared_pct     = 30;
    hn_ack_delay      = 6;
    hn_credit_delay   = 3;
    tag_gnt_pct       = 80;
    tag_wr_block      = 1'b0;
    rb_force          = 1'b0;
    data_gnt_pct      = 80;
    comp_ack_pct      = 80;
    fill_rsp_pct      = 80;
    busy_pct          = 5;
    hold_pct          = 3;
    snp_dat_pct       = 5;
    wb_read_pct       = 20;
    drain_pct         = 100;
    wait_force        = '0;
    hn_hold_acks      = 1'b0;
    hn_hold_reqs      = 1'b0;
    busy_force        = '0;
    hold_force        = 1'b0;
  endtask

  // The credit outputs come from flops, so link up raised inside a cycle shows on them
  // only after the next edge.
  task automatic do_reset(input int link_delay);
    rst_n   = 1'b0;
    link_up = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (link_delay) @(posedge clk);
    #1 link_up = 1'b1;
    #1;
    if (fill_credit || ack_credit) fail("a credit output follows link_up inside the cycle");
    @(posedge clk);
    #1;
    if (!fill_credit || !ack_credit) fail("no credit in the cycle after link up");
  endtask

  function automatic int read_id_of(input line_t line);
    for (int m = 0; m < MshrNum; m++) begin
      if (hn_id_busy[m] && hn_id_line[m] == line) return m;
    end
    return -1;
  endfunction

  // secondary misses merge into one read and every load is answered
  task automatic test_merge();
    int reads;
    line_t line = make_line(100, 3);
    $display("[%s %0d] test_merge", Name, cycle);
    reads = req_log.size();
    for (int i = 0; i < 8; i++) push_load(line, i, (i % 3 == 0) ? 8'h0f : 8'h00);
    for (int i = 0; i < 4; i++) push_load(line, i, 8'h00);
    wait_idle(2000, "merge");
    if (req_log.size() - reads != 1) fail("secondary misses were not merged");
  endtask

  // a full load-wait pool and a full overlay table stop the pipe
  task automatic test_pool_full();
    int start;
    bit saw_full;
    bit saw_overlay_full;
    $display("[%s %0d] test_pool_full", Name, cycle);
    hn_latency        = 300;
    hn_latency_jitter = 0;
    saw_full          = 1'b0;
    for (int l = 0; l < int'(PoolNum) / 8 + 2; l++) begin
      for (int d = 0; d < 8; d++) push_load(make_line(200 + l, 10 + l), d, 8'h00);
    end
    start = cycle;
    while (cycle - start < 200) begin
      @(posedge clk);
      if ((loads_out == int'(PoolNum)) && !ld_miss_room1) saw_full = 1'b1;
    end
    if (!saw_full) fail("load-wait pool never reported full");
    hn_latency = 12;
    wait_idle(3000, "pool full");

    hn_latency       = 200;
    saw_overlay_full = 1'b0;
    for (int l = 0; l < int'(OverlayNum) + 2; l++) push_load(make_line(230 + l, 20 + l), l, 8'h3c);
    start = cycle;
    while (cycle - start < 100) begin
      @(posedge clk);
      if ((overlays_out == int'(OverlayNum)) && !ld_miss_room1) saw_overlay_full = 1'b1;
    end
    if (!saw_overlay_full) fail("overlay table never reported full");
    hn_latency = 12;
    wait_idle(3000, "overlay full");
  endtask

  // more lines than mshrs: the rest wait in the pool and allocate in age order
  task automatic test_mshr_full();
    int base;
    $display("[%s %0d] test_mshr_full", Name, cycle);
    hn_latency        = 60;
    hn_latency_jitter = 0;
    base              = req_log.size();
    for (int i = 0; i < 12; i++) push_load(make_line(300 + i, 30 + i), 0, 8'h00);
    wait_idle(3000, "mshr full");
    if (req_log.size() - base != 12) fail("not every line was requested");
    for (int i = 0; i < 12; i++) begin
      if (req_log[base+i] != make_line(300 + i, 30 + i)) fail("mshrs not allocated in age order");
    end
    hn_latency        = 12;
    hn_latency_jitter = 6;
  endtask

  // a full set of dirty lines: the miss evicts the pseudo-lru way and writes it back
  task automatic test_dirty_victim();
    int set = 40;
    int expect_way;
    line_t victim;
    int wbs;
    $display("[%s %0d] test_dirty_victim", Name, cycle);
    busy_pct = 0;
    hold_pct = 0;
    for (int w = 0; w < NumWays; w++) begin
      preload(make_line(400 + w, set), w, MesiM, pattern(make_line(400 + w, set)
              ) ^ {16{32'hdead_0000 + w}});
    end
    tm_lru[set] = 7'b1010011;
    expect_way  = plru_victim(tm_lru[set]);
    victim      = make_line(400 + expect_way, set);
    @(posedge clk);
    wbs = stat_writebacks;
    push_load(make_line(500, set), 2, 8'h00);
    wait_idle(2000, "dirty victim");
    if (stat_writebacks != wbs + 1) fail("dirty victim was not written back");
    if (tm_find(victim) >= 0) fail("pseudo-lru victim still present");
    if (tm_find(make_line(500, set)) != expect_way) fail("line not installed in the victim way");
    if (hn_mem[victim] != golden[victim]) fail("home node did not get the victim data");

    // invalid ways are used first, from way set mod 8 upward
    set = 45;
    for (int w = 0; w < NumWays; w++) begin
      if (w != 3 && w != 6)
        preload(make_line(600 + w, set), w, MesiE, pattern(make_line(600 + w, set)));
    end
    @(posedge clk);
    push_load(make_line(700, set), 0, 8'h00);
    wait_idle(2000, "invalid way");
    if (tm_find(make_line(700, set)) != 6) fail("invalid way search does not start at set mod 8");
    busy_pct = 5;
    hold_pct = 3;
  endtask

  // a miss to a line whose write-back is not acknowledged waits for WB_ACK
  task automatic test_writeback_hold();
    int set = 50;
    line_t victim;
    int start;
    $display("[%s %0d] test_writeback_hold", Name, cycle);
    for (int w = 0; w < NumWays; w++) begin
      preload(make_line(800 + w, set), w, MesiM, pattern(make_line(800 + w, set)
              ) ^ {16{32'h0bad_0000 + w}});
    end
    tm_lru[set] = '0;
    victim = make_line(800 + plru_victim('0), set);
    @(posedge clk);
    hn_hold_acks = 1'b1;
    push_load(make_line(900, set), 0, 8'h00);
    start = cycle;
    while (!wb_expect.exists(
        victim
    )) begin
      @(posedge clk);
      if (cycle - start > 500) fail("victim never evicted");
    end
    push_load(victim, 1, 8'h00);
    push_store(victim, 2);
    repeat (150) @(posedge clk);
    foreach (req_log[i]) begin
      if (req_log[i] == victim) fail("read issued before WB_ACK");
    end
    hn_hold_acks = 1'b0;
    wait_idle(3000, "writeback hold");
  endtask

  // a store to an s line refetches it into the way it already holds
  task automatic test_upgrade();
    int set = 55;
    line_t line = make_line(1000, set);
    int ups;
    $display("[%s %0d] test_upgrade", Name, cycle);
    for (int w = 0; w < NumWays; w++) begin
      preload(make_line(1000 + w, set), w, (w == 5) ? MesiS : MesiE, pattern(
              make_line(1000 + w, set)));
    end
    line = make_line(1005, set);
    @(posedge clk);
    ups = stat_upgrades;
    push_store(line, 1);
    push_store(line, 3);
    wait_idle(2000, "upgrade");
    if (stat_upgrades == ups) fail("no upgrade was requested");
    if (tm_find(line) != 5) fail("upgrade did not refill the recorded way");
    if (tm_state[set][5].mesi != MesiM) fail("upgraded line not written");

    // the pseudo-lru way is reserved by a slow upgrade, a faster miss must pick another
    set = 56;
    for (int w = 0; w < NumWays; w++) begin
      preload(make_line(1200 + w, set), w, (w == 2) ? MesiS : MesiE, pattern(
              make_line(1200 + w, set)));
    end
    tm_lru[set] = 7'b0000010;
    if (plru_victim(tm_lru[set]) != 2) fail("test setup: pseudo-lru does not point at way 2");
    hn_latency        = 80;
    hn_latency_jitter = 0;
    busy_pct          = 0;
    @(posedge clk);
    push_store(make_line(1202, set), 0);
    while (read_id_of(make_line(1202, set)) < 0) begin
      @(posedge clk);
    end
    hn_latency = 5;
    push_load(make_line(1300, set), 0, 8'h00);
    wait_idle(2000, "reserved way");
    if (tm_find(make_line(1202, set)) != 2) fail("upgrade lost its way");
    if (tm_find(make_line(1300, set)) == 2) fail("reserved way chosen as victim");
    if (tm_find(make_line(1300, set)) < 0) fail("miss not installed");
    hn_latency        = 12;
    hn_latency_jitter = 6;
    busy_pct          = 5;
  endtask

  // a store that joins a load miss before its request leaves turns it into RD_UNIQUE
  task automatic test_join_unique();
    int base;
    int ups;
    int start;
    line_t line = make_line(1400, 57);
    $display("[%s %0d] test_join_unique", Name, cycle);
    hn_shared_pct = 100;
    hn_hold_reqs  = 1'b1;
    repeat (20) @(posedge clk);
    // use up the credits the unit holds, in clean sets, so the next request has to wait
    for (int i = 0; i < hn_req_depth; i++) push_load(make_line(1410 + i, 4 + i), 0, 8'h00);
    start = cycle;
    while ((hn_req_credits_q.size() < hn_req_depth) || (loads_out > 0) || (mshr_busy != 0)) begin
      @(posedge clk);
      if (cycle - start > 3000) begin
        fail($sformatf("test setup: REQ credits not used up (%0d at the home node, %0d loads, %0d mshrs)",
                       hn_req_credits_q.size(), loads_out, mshr_busy));
      end
    end
    base = 0;
    ups  = stat_upgrades;
    push_load(line, 4, 8'h00);
    repeat (5) @(posedge clk);
    push_store(line, 1);
    repeat (20) @(posedge clk);
    foreach (req_log[i]) begin
      if (req_log[i] == line) fail("test setup: read left before the store joined");
    end
    hn_hold_reqs = 1'b0;
    wait_idle(2000, "join unique");
    foreach (req_log[i]) begin
      if (req_log[i] == line) base++;
    end
    if (base != 1) fail("load and store to one line sent more than one read");
    if (stat_upgrades != ups) fail("store joined before the request still needed an upgrade");
    if (tm_state[57][tm_find(line)].mesi != MesiM) fail("joined store not written");
    hn_shared_pct = 30;
  endtask

  // an upgrade drain in the cycle its s way is evicted must be refused
  task automatic test_upgrade_race();
    int set_dirty = 58;
    int set = 59;
    line_t shared_line = make_line(1502, set);
    int start;
    $display("[%s %0d] test_upgrade_race", Name, cycle);
    busy_pct          = 0;
    hold_pct          = 0;
    hn_latency_jitter = 0;
    tag_gnt_pct       = 100;
    data_gnt_pct      = 100;
    for (int w = 0; w < NumWays; w++) begin
      preload(make_line(1600 + w, set_dirty), w, MesiM, pattern(make_line(1600 + w, set_dirty)
              ) ^ {16{32'h1234_0000}});
      preload(make_line(1500 + w, set), w, (w == 2) ? MesiS : MesiE, pattern(
              make_line(1500 + w, set)));
    end
    tm_lru[set_dirty] = 7'b0000101;
    tm_lru[set]       = 7'b0000010;
    busy_force        = NumWays'(1) << 2;
    @(posedge clk);
    push_load(make_line(1700, set_dirty), 0, 8'h00);
    push_load(make_line(1701, set), 0, 8'h00);
    start = cycle;
    while (!(|(dut.u_fill.fb_chosen_q & ~dut.u_fill.fb_evicted_q))) begin
      @(posedge clk);
      if (cycle - start > 500) fail("victim for the race never chosen");
    end
    repeat (20) @(posedge clk);
    busy_force = '0;
    push_store(shared_line, 0);
    wait_idle(2000, "upgrade race");
    if (tm_find(make_line(1701, set)) < 0) fail("miss of the race not installed");
    if (tm_state[set][tm_find(shared_line)].mesi != MesiM) fail("racing store not written");
    default_knobs();
  endtask

  // an errored fill answers its loads with error, drops its stores, still acknowledges
  task automatic test_fill_error();
    int drops;
    int errors;
    int ups;
    line_t line = make_line(1100, 60);
    $display("[%s %0d] test_fill_error", Name, cycle);
    hn_error_pct = 100;
    drops = stat_drops;
    errors = stat_errors;
    push_store(line, 0);
    push_load(line, 1, 8'h00);
    push_load(line, 2, 8'hf0);
    push_store(line, 2);
    wait_idle(2000, "fill error");
    hn_error_pct = 0;
    if (stat_errors - errors != 2) fail("loads were not answered with error");
    if (stat_drops - drops != 2) fail("stores were not dropped");
    if (tm_find(line) >= 0) fail("errored fill installed a line");

    // an errored upgrade drops the S copy, because the home node no longer lists it
    line = make_line(1150, 61);
    preload(line, 3, MesiS, pattern(line));
    @(posedge clk);
    hn_error_pct = 100;
    drops = stat_drops;
    ups = stat_upgrades;
    push_store(line, 1);
    wait_idle(2000, "errored upgrade");
    hn_error_pct = 0;
    if (stat_upgrades == ups) fail("the store to the S line did not upgrade");
    if (stat_drops - drops != 1) fail("the store of the errored upgrade was not dropped");
    if (tm_find(line) >= 0) fail("an errored upgrade left its S copy");
  endtask


  // COMP_ACK of an E grant waits while a store is bound to its mshr, S and errors do not
  task automatic test_comp_ack_hold();
    int start;
    int id;
    int held;
    line_t line;
    $display("[%s %0d] test_comp_ack_hold", Name, cycle);
    busy_pct = 0;
    hold_pct = 0;
    wait_force = '1;

    // S grant and errored fill leave although every wait bit is high
    hn_shared_pct = 100;
    push_load(make_line(6000, 16), 0, 8'h00);
    wait_idle(2000, "S grant under a forced wait");
    hn_shared_pct = 0;
    hn_error_pct  = 100;
    push_load(make_line(6001, 17), 1, 8'h00);
    wait_idle(2000, "fill error under a forced wait");
    hn_error_pct = 0;

    // an E grant installs and answers its loads, then waits for the bit
    line = make_line(6002, 18);
    push_load(line, 2, 8'h00);
    push_load(line, 5, 8'h0f);
    start = cycle;
    while (loads_out > 0 || load_queue.size() > 0 || tm_find(
        line
    ) < 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail("E grant was not installed");
    end
    id = read_id_of(line);
    if (id < 0) fail("read of the E grant already acknowledged");
    repeat (60) @(posedge clk);
    if (read_id_of(line) != id) fail("E grant acknowledged while its wait bit was high");
    if (mshr_busy == 0) fail("held mshr not counted as busy");
    wait_force = '0;
    wait_idle(200, "E grant after the wait bit fell");

    // four stores wait on one RD_UNIQUE and drain one a cycle after the install
    held = stat_held_acks;
    hn_latency = 30;
    hn_latency_jitter = 0;
    for (int r = 0; r < 4; r++) push_store(make_line(6003, 19), r);
    start = stat_hold_cycles;
    wait_idle(3000, "slow stores");
    if (stat_hold_cycles - start < 3) fail("COMP_ACK was not held for the stores");
    if (stat_held_acks != held + 1) fail("E grant of the stores not acknowledged once");
    if (tm_state[19][tm_find(make_line(6003, 19))].mesi != MesiM) fail("stores not written");
    default_knobs();
  endtask

  // random mix over a small address space with every source of backpressure
  task automatic test_random(input int loads, input int stores);
    int set;
    int tag;
    $display("[%s %0d] test_random", Name, cycle);
    hn_error_pct    = 3;
    hn_credit_delay = 8;
    tag_gnt_pct     = 70;
    data_gnt_pct    = 70;
    comp_ack_pct    = 60;
    fill_rsp_pct    = 60;
    drain_pct       = 60;
    for (int i = 0; i < loads + stores; i++) begin
      set = 8 + int'($urandom_range(3, 0));
      tag = 2000 + int'($urandom_range(15, 0));
      if ($urandom_range(loads + stores - 1, 0) < loads) begin
        push_load(make_line(tag, set), int'($urandom_range(7, 0)), chance(20
                  ) ? 8'($urandom()) : 8'h00);
      end else begin
        push_store(make_line(tag, set), int'($urandom_range(3, 0)));
      end
      if (chance(30)) @(posedge clk);
      while (load_queue.size() > 40) @(posedge clk);
    end
    wait_idle(20000, "random");
    default_knobs();
  endtask





  // transaction control from the tests: begin and commit take effect at the next edge
  task automatic tx_begin();
    #1 tx_cmd = 1;
    @(posedge clk);
    #1;
    if (!tx_active) fail("transaction did not start");
  endtask

  task automatic tx_commit();
    #1 tx_cmd = 2;
    @(posedge clk);
    #1;
  endtask

  task automatic tx_abort_now();
    #1 tx_abort_req = 1'b1;
    @(posedge clk);
    #1 tx_abort_req = 1'b0;
  endtask

  // reference pseudo-lru restricted to a set of ways, walked from the root
  function automatic int plru_pick(input logic [LruBits-1:0] lru, input logic [NumWays-1:0] mask);
    int node = 0;
    int lo = 0;
    int size = NumWays;
    bit upper;
    while (size > 1) begin
      upper = lru[node];
      if (upper && (((mask >> (lo + size / 2)) & ((1 << (size / 2)) - 1)) == 0)) upper = 1'b0;
      if (!upper && (((mask >> lo) & ((1 << (size / 2)) - 1)) == 0)) upper = 1'b1;
      if (upper) lo += size / 2;
      node = 2 * node + 1 + (upper ? 1 : 0);
      size = size / 2;
    end
    return lo;
  endfunction

  // transactional loads set r at install, an abort clears their mark
  task automatic test_tx();
    bit saw_busy;
    int start;
    $display("[%s %0d] test_tx", Name, cycle);
    tx_begin();
    saw_busy = 1'b0;
    push_load(make_line(4000, 12), 0, 8'h00, 1'b1);
    push_load(make_line(4000, 12), 3, 8'h00, 1'b0);
    push_load(make_line(4001, 13), 1, 8'h00, 1'b0);
    start = cycle;
    while (!idle()) begin
      @(posedge clk);
      saw_busy |= tx_busy;
      if (cycle - start > 2000) fail("tx loads did not finish");
    end
    if (!saw_busy) fail("tx_busy never raised for a transactional waiter");
    if (tx_busy) fail("tx_busy after the transactional load was answered");
    if (tm_state[12][tm_find(make_line(4000, 12))].r != 1'b1) fail("r not set by the install");
    if (tm_state[13][tm_find(make_line(4001, 13))].r) fail("r set for a plain load miss");

    // the abort removes the marks of waiting loads, so their fills set no r
    hn_latency = 60;
    push_load(make_line(4002, 14), 0, 8'h00, 1'b1);
    push_load(make_line(4003, 15), 0, 8'h00, 1'b1);
    start = cycle;
    while (!tx_busy) begin
      @(posedge clk);
      if (cycle - start > 200) fail("tx_busy not raised");
    end
    repeat (20) @(posedge clk);
    if (loads_out != 2) fail("test setup: the transactional loads were answered before the abort");
    tx_abort_now();
    @(posedge clk);
    if (tx_busy) fail("tx_busy after an abort");
    wait_idle(2000, "tx abort");
    if (tm_state[14][tm_find(make_line(4002, 14))].r) fail("r set by a fill after the abort");
    if (tm_state[15][tm_find(make_line(4003, 15))].r) fail("r set by a fill after the abort");
    hn_latency = 12;
  endtask

  // transactional stores that join or allocate an mshr make it a transactional waiter
  task automatic test_tx_store();
    line_t line = make_line(7100, 23);
    int start;
    int id;
    $display("[%s %0d] test_tx_store", Name, cycle);
    busy_pct          = 0;
    hold_pct          = 0;
    hn_latency        = 60;
    hn_latency_jitter = 0;
    tx_begin();

    // join: a plain load miss holds the mshr, the transactional store waits on it
    push_load(line, 0, 8'h00);
    start = cycle;
    while (read_id_of(
        line
    ) < 0) begin
      @(posedge clk);
      if (cycle - start > 200) fail("read of the load miss not sent");
    end
    id = read_id_of(line);
    if (tx_busy) fail("tx_busy for a plain load miss");
    push_store(line, 1, 1'b1);
    start = cycle;
    while (!(store_buffer.size() > 0 && store_buffer[0].waiting)) begin
      @(posedge clk);
      if (cycle - start > 200) fail("transactional store did not join the mshr");
    end
    if (store_buffer[0].id != id) fail("test setup: the store did not join the load miss");
    wait_idle(2000, "transactional join");
    if (tx_busy) fail("tx_busy with no transactional waiter left");

    // allocation by the transactional store itself
    push_store(make_line(7101, 24), 2, 1'b1);
    start = cycle;
    while (!(store_buffer.size() > 0 && store_buffer[0].waiting)) begin
      @(posedge clk);
      if (cycle - start > 200) fail("transactional store miss not accepted");
    end
    wait_idle(2000, "transactional allocation");
    if (tx_busy) fail("tx_busy with no transactional waiter left");
    if (!tm_state[24][tm_find(make_line(7101, 24))].w) fail("transactional store did not set W");
    tx_commit();
    default_knobs();
  endtask

  // Victims avoid R and W lines. With only read- and write-set lines left, the base build
  // asks for a capacity abort and chooses again once the abort has invalidated the W
  // lines, and the sig build evicts a read-set line into the signature.
  task automatic test_victim_avoid();
    int set = 33;
    int first;
    int second;
    int aborts;
    int inserts;
    int expect_way;
    logic [NumWays-1:0] mask;
    line_t line;
    $display("[%s %0d] test_victim_avoid", Name, cycle);
    busy_pct = 0;
    hold_pct = 0;
    tx_begin();
    for (int w = 0; w < NumWays; w++) begin
      line = make_line(8000 + w, set);
      if (w < 4) begin
        preload(line, w, MesiM, pattern(line) ^ {16{32'h7777_0000 + w}}, 1'b0, 1'b1, pattern(line));
      end else if (w < 6) begin
        preload(line, w, (w == 5) ? MesiM : MesiE, pattern(line) ^ {16{32'h5555_0000 + w}}, 1'b1);
      end else begin
        preload(line, w, MesiE, pattern(line));
      end
    end
    tm_lru[set] = '0;
    if (plru_victim(tm_lru[set]) >= 4) fail("test setup: pseudo-lru already points at a plain way");
    @(posedge clk);

    first = plru_pick(tm_lru[set], 8'b1100_0000);
    push_load(make_line(8100, set), 0, 8'h00, 1'b1);
    wait_idle(2000, "first plain victim");
    if (tm_find(make_line(8100, set)) != first) begin
      fail($sformatf("victim way %0d, expected plain way %0d", tm_find(make_line(8100, set)), first));
    end
    second = 6 + 7 - first;
    push_load(make_line(8101, set), 0, 8'h00, 1'b1);
    wait_idle(2000, "second plain victim");
    if (tm_find(make_line(8101, set)) != second) fail("second victim is not the last plain way");

    aborts  = stat_capacity_aborts;
    inserts = stat_sig_inserts;
    mask    = 8'b1111_0000;
    expect_way = SigEnable ? plru_pick(tm_lru[set], mask) : (set % NumWays);
    push_load(make_line(8102, set), 0, 8'h00, 1'b1);
    wait_idle(2000, "read- and write-set victims");
    if (tm_find(make_line(8102, set)) != expect_way) begin
      fail($sformatf("victim way %0d, expected %0d", tm_find(make_line(8102, set)), expect_way));
    end
    if (SigEnable) begin
      if (stat_capacity_aborts != aborts) fail("capacity abort with a read-set victim available");
      if (stat_sig_inserts != inserts + 1) fail("read-set victim not inserted into the signature");
      tx_commit();
    end else begin
      if (stat_capacity_aborts != aborts + 1) fail("no single capacity abort for a full read set");
      if (tx_active) fail("transaction still active after the capacity abort");
      for (int w = 0; w < 4; w++) begin
        if ((w != expect_way) && (tm_state[set][w].mesi != MesiI)) fail("W line kept by the abort");
      end
    end
    default_knobs();
  endtask

  // a set of W lines: capacity abort, then the choice is made again in a freed way
  task automatic test_capacity_abort();
    int set = 34;
    int aborts;
    line_t line;
    $display("[%s %0d] test_capacity_abort", Name, cycle);
    busy_pct = 0;
    hold_pct = 0;
    tx_begin();
    for (int w = 0; w < NumWays; w++) begin
      line = make_line(8200 + w, set);
      preload(line, w, MesiM, pattern(line) ^ {16{32'h3333_0000 + w}}, 1'b0, 1'b1, pattern(line));
    end
    @(posedge clk);
    aborts = stat_capacity_aborts;
    push_load(make_line(8300, set), 1, 8'h00, 1'b1);
    wait_idle(2000, "capacity abort");
    if (stat_capacity_aborts != aborts + 1) fail("no single capacity abort for a full write set");
    if (tx_active) fail("transaction still active after the capacity abort");
    if (tm_find(make_line(8300, set)) != set % NumWays) fail("miss not placed in the first freed way");
    if (tm_state[set][set%NumWays].r) fail("r set by a fill whose load lost its mark");
    // the old write set reads back the value from before the transaction
    push_load(make_line(8203, set), 0, 8'h00);
    wait_idle(2000, "read after the capacity abort");
    default_knobs();
  endtask

  // victim choice, evictions and capacity requests wait while victim_hold is high
  task automatic test_victim_hold();
    int set = 35;
    int start;
    int aborts;
    line_t line;
    $display("[%s %0d] test_victim_hold", Name, cycle);
    busy_pct = 0;
    hold_pct = 0;
    for (int w = 0; w < NumWays; w++) begin
      preload(make_line(8400 + w, set), w, MesiE, pattern(make_line(8400 + w, set)));
    end
    @(posedge clk);
    hold_force = 1'b1;
    push_load(make_line(8500, set), 0, 8'h00);
    start = cycle;
    while (cycle - start < 80) begin
      @(posedge clk);
      if (tm_find(make_line(8500, set)) >= 0) fail("fill installed while victim choice is held");
    end
    if (dut.u_fill.fb_valid_q == '0) fail("test setup: the fill did not arrive during the hold");
    if ((dut.u_fill.fb_chosen_q & dut.u_fill.fb_valid_q) != '0) fail("victim chosen during the hold");
    hold_force = 1'b0;
    wait_idle(2000, "victim hold");
    if (tm_find(make_line(8500, set)) < 0) fail("fill not installed after the hold");

    // a capacity abort waits for the hold as well
    set = 36;
    tx_begin();
    for (int w = 0; w < NumWays; w++) begin
      line = make_line(8600 + w, set);
      preload(line, w, MesiM, pattern(line) ^ {16{32'h4444_0000 + w}}, 1'b0, 1'b1, pattern(line));
    end
    @(posedge clk);
    aborts     = stat_capacity_aborts;
    hold_force = 1'b1;
    push_load(make_line(8700, set), 0, 8'h00, 1'b1);
    repeat (80) @(posedge clk);
    if (dut.u_fill.fb_valid_q == '0) fail("test setup: the fill did not arrive during the hold");
    if (stat_capacity_aborts != aborts || !tx_active) fail("capacity abort during the hold");
    hold_force = 1'b0;
    wait_idle(2000, "capacity abort after the hold");
    if (stat_capacity_aborts != aborts + 1) fail("no capacity abort after the hold");
    default_knobs();
  endtask

  // a fill error that drops a transactional store aborts, a plain one or one after the
  // abort does not
  task automatic test_tx_fill_error();
    int errors;
    int aborts;
    int start;
    $display("[%s %0d] test_tx_fill_error", Name, cycle);
    busy_pct     = 0;
    hold_pct     = 0;
    hn_error_pct = 100;
    errors       = stat_error_aborts;
    aborts       = stat_aborts;
    tx_begin();
    push_store(make_line(8800, 41), 0, 1'b1);
    wait_idle(2000, "transactional store under a fill error");
    if (stat_error_aborts != errors + 1) fail("dropped transactional store did not abort");
    if (stat_aborts != aborts + 1 || tx_active) fail("transaction not aborted by the fill error");

    push_store(make_line(8801, 42), 1, 1'b0);
    wait_idle(2000, "plain store under a fill error");
    if (stat_error_aborts != errors + 1) fail("plain store drop raised an abort");

    hn_latency = 80;
    tx_begin();
    push_store(make_line(8802, 43), 2, 1'b1);
    start = cycle;
    while (!(store_buffer.size() > 0 && store_buffer[0].waiting)) begin
      @(posedge clk);
      if (cycle - start > 200) fail("transactional store miss not accepted");
    end
    tx_abort_now();
    wait_idle(2000, "fill error after the abort");
    if (stat_error_aborts != errors + 1) fail("fill error after the abort raised an abort");
    default_knobs();
  endtask

  // a transactional store to an S line upgrades it, and an abort then leaves the upgrade
  // without a waiter, so its errored fill drops the copy with no transactional store
  task automatic orphan_upgrade(input line_t line, input int way);
    int start;
    preload(line, way, MesiS, pattern(line));
    @(posedge clk);
    tx_begin();
    push_store(line, 0, 1'b1);
    start = cycle;
    while (read_id_of(
        line
    ) < 0) begin
      @(posedge clk);
      if (cycle - start > 200) fail("test setup: upgrade of the S line not sent");
    end
    tx_abort_now();
  endtask

  // a transactional load that hits the S copy puts it in the read set
  task automatic read_shared(input line_t line, input int way);
    int set = int'(line_set(line));
    tx_begin();
    push_load(line, 0, 8'h00, 1'b1);
    repeat (5) @(posedge clk);
    if (!tm_state[set][way].r) fail("test setup: the transactional load did not set r");
    if (read_id_of(line) < 0) fail("test setup: the errored upgrade came back before the load");
  endtask

  // An errored upgrade that drops a read-set copy aborts with a capacity request. There is
  // no request once an abort has cleared R, when an abort takes the cycle of the drop, or
  // while victim_hold marks the commit cycles.
  // A transactional load that joins in the cycle of the tag write is not in its R bit,
  // which was taken the cycle before, so the row is written a second time with R.
  task automatic test_late_mark();
    line_t line;
    int lost;
    int aborts;
    int start;
    $display("[%s %0d] test_late_mark", Name, cycle);
    busy_pct     = 0;
    hold_pct     = 0;
    tag_gnt_pct  = 100;
    tag_wr_block = 1'b1;
    line = make_line(4100, 30);
    tx_begin();
    push_load(line, 0, 8'h00, 1'b0);
    start = cycle;
    while (!dut.u_fill.tw_req_q) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("test setup: no tag write offered");
    end
    lost   = stat_lost_r;
    aborts = stat_aborts;
    push_load(line, 1, 8'h00, 1'b1);
    tag_wr_block = 1'b0;
    wait_idle(2000, "late mark");
    if (stat_lost_r != lost + 1) fail("test setup: the load did not join in the tag write cycle");
    if (stat_aborts != aborts || !tx_active) fail("late mark aborted the transaction");
    if (tm_find(line) < 0 || !tm_state[30][tm_find(line)].r) fail("late mark not in the line");
    tx_abort_now();
    wait_idle(200, "abort after the late mark");
    default_knobs();
  endtask

  // A load served from the row buffer may set R on a victim in its judging cycle. The
  // eviction still goes ahead and the transaction aborts with a capacity cause.
  task automatic test_victim_touch();
    int set = 34;
    int victim;
    int late;
    int aborts;
    int start;
    $display("[%s %0d] test_victim_touch", Name, cycle);
    busy_pct = 0;
    hold_pct = 0;
    for (int w = 0; w < NumWays; w++) preload(make_line(8200 + w, set), w, MesiE, pattern(make_line(8200 + w, set)));
    tm_lru[set] = '0;
    victim = plru_victim(tm_lru[set]);
    tx_begin();
    late   = stat_late_r_victims;
    aborts = stat_capacity_aborts;
    push_load(make_line(8300, set), 0, 8'h00, 1'b0);
    start = cycle;
    @(posedge clk);
    #1;
    while (2'(dut.u_fill.phase_q) != 2'd1) begin
      @(posedge clk);
      #1;
      if (cycle - start > 500) fail("test setup: no judging cycle");
    end
    rb_force = 1'b1;
    push_load(make_line(8200 + victim, set), 0, 8'h00, 1'b1);
    @(posedge clk);
    #1 rb_force = 1'b0;
    wait_idle(2000, "victim touched in its judging cycle");
    if (stat_late_r_victims != late + 1) fail("test setup: the victim was not touched in its judging cycle");
    if (stat_capacity_aborts != aborts + 1) fail("R taken in the judging cycle raised no capacity abort");
    default_knobs();
  endtask

  task automatic test_read_set_error();
    line_t line;
    int errors;
    int aborts;
    int requests;
    int start;
    $display("[%s %0d] test_read_set_error", Name, cycle);
    busy_pct          = 0;
    hold_pct          = 0;
    hn_error_pct      = 100;
    hn_latency        = 80;
    hn_latency_jitter = 0;

    line = make_line(9800, 45);
    orphan_upgrade(line, 2);
    errors = stat_error_aborts;
    aborts = stat_aborts;
    read_shared(line, 2);
    wait_idle(2000, "errored upgrade of a read-set line");
    if (tm_find(line) >= 0) fail("errored upgrade left its S copy");
    if (stat_error_aborts != errors + 1) fail("dropped read-set copy did not abort");
    if (stat_aborts != aborts + 1 || tx_active) begin
      fail("transaction not aborted by the lost read set");
    end

    // the abort has cleared R before the fill comes back
    line = make_line(9801, 46);
    orphan_upgrade(line, 3);
    requests = stat_capacity_requests;
    wait_idle(2000, "errored upgrade after the abort");
    if (tm_find(line) >= 0) fail("errored upgrade left its S copy");
    if (stat_capacity_requests != requests) fail("capacity abort requested after the abort");

    // an explicit abort in the cycle of the drop
    line = make_line(9802, 47);
    orphan_upgrade(line, 4);
    read_shared(line, 4);
    aborts   = stat_aborts;
    requests = stat_capacity_requests;
    start    = cycle;
    #1;
    while (!(victim_inval_valid && (int'(victim_inval_set) == 47) &&
             (int'(victim_inval_way) == 4))) begin
      @(posedge clk);
      #1;
      if (cycle - start > 500) fail("test setup: the S copy was not dropped");
    end
    tx_abort_req = 1'b1;
    @(posedge clk);
    #1 tx_abort_req = 1'b0;
    wait_idle(2000, "errored upgrade in the abort cycle");
    if (stat_aborts != aborts + 1) fail("not exactly one abort for a drop in the abort cycle");
    if (stat_capacity_requests != requests) fail("capacity abort requested after the abort");

    // the commit takes the cycle of the drop
    line = make_line(9803, 48);
    orphan_upgrade(line, 5);
    read_shared(line, 5);
    aborts     = stat_aborts;
    requests   = stat_capacity_requests;
    hold_force = 1'b1;
    start      = cycle;
    while (tm_find(line) >= 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail("test setup: the S copy was not dropped");
    end
    tx_commit();
    hold_force = 1'b0;
    wait_idle(2000, "errored upgrade in the commit cycles");
    if (stat_capacity_requests != requests) fail("capacity abort requested in the commit cycles");
    if (stat_aborts != aborts) fail("committed transaction aborted");
    default_knobs();
  endtask

  // The first transactional store to a dirty line takes a clean copy (WR_CLEAN, WB_ACK,
  // M to E) and writes afterwards. An abort then leaves the home node with the old value.
  // A copy whose REQ has not left is dropped by an abort, one already sent completes.
  task automatic test_clean_copy();
    line_t line = make_line(9000, 37);
    data_t old_value;
    int copies;
    int acks;
    int cleans;
    int drops;
    int busy;
    int start;
    $display("[%s %0d] test_clean_copy", Name, cycle);
    busy_pct    = 0;
    hold_pct    = 0;
    wb_read_pct = 0;
    old_value = pattern(line) ^ {16{32'h9999_0000}};
    preload(line, 3, MesiM, old_value);
    @(posedge clk);
    copies = stat_copies;
    acks   = stat_clean_acks;
    cleans = stat_wr_cleans;
    busy   = stat_busy_cycles;
    tx_begin();
    push_store(line, 1, 1'b1);
    wait_idle(2000, "clean copy");
    if (stat_copies != copies + 1) fail("no single clean copy taken");
    if (stat_wr_cleans != cleans + 1) fail("no single WR_CLEAN sent");
    if (stat_clean_acks != acks + 1) fail("no clean acknowledge");
    if (stat_busy_cycles == busy) fail("the drain was never turned away while the copy was open");
    if (hn_get(line) != old_value) fail("home node did not take the clean copy");
    if (!(tm_state[37][3].mesi == MesiM && tm_state[37][3].w)) fail("store not written after the copy");
    tx_abort_now();
    @(posedge clk);
    if (tm_find(line) >= 0) fail("written line kept by the abort");
    push_load(line, 2, 8'h00);
    wait_idle(2000, "read after the aborted store");

    // no credit for the WR_CLEAN: the abort drops the copy
    line = make_line(9001, 38);
    preload(line, 4, MesiM, pattern(line) ^ {16{32'h8888_0000}});
    hn_hold_reqs = 1'b1;
    for (int i = 0; i < hn_req_depth; i++) push_load(make_line(9100 + i, 50 + i), 0, 8'h00);
    start = cycle;
    while (hn_req_credits_q.size() < hn_req_depth) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("test setup: REQ credits not used up");
    end
    copies = stat_copies;
    cleans = stat_wr_cleans;
    drops  = stat_copy_drops;
    acks   = stat_clean_acks;
    tx_begin();
    push_store(line, 0, 1'b1);
    start = cycle;
    while (stat_copies == copies) begin
      @(posedge clk);
      if (cycle - start > 500) fail("clean copy not taken");
    end
    repeat (10) @(posedge clk);
    tx_abort_now();
    repeat (3) @(posedge clk);
    if (stat_copy_drops != drops + 1) fail("unsent clean copy not dropped by the abort");
    push_store(line, 2, 1'b0);
    start = cycle;
    while (store_buffer.size() > 0 || store_queue.size() > 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail("plain store waits for a dropped clean copy");
    end
    hn_hold_reqs = 1'b0;
    wait_idle(3000, "dropped clean copy");
    if (stat_wr_cleans != cleans) fail("WR_CLEAN sent for a dropped copy");
    if (stat_clean_acks != acks) fail("clean acknowledge for a dropped copy");

    // WR_CLEAN already sent: the abort lets it complete, and the line turns E
    line = make_line(9002, 39);
    preload(line, 5, MesiM, pattern(line) ^ {16{32'h6666_0000}});
    @(posedge clk);
    hn_hold_acks = 1'b1;
    cleans = stat_wr_cleans;
    acks   = stat_clean_acks;
    tx_begin();
    push_store(line, 3, 1'b1);
    start = cycle;
    while (stat_wr_cleans == cleans) begin
      @(posedge clk);
      if (cycle - start > 500) fail("WR_CLEAN not sent");
    end
    tx_abort_now();
    repeat (20) @(posedge clk);
    if (stat_clean_acks != acks) fail("clean acknowledge before the WB_ACK");

    // the way of the open copy is no victim although the pseudo-lru points at it
    for (int w = 0; w < NumWays; w++) begin
      if (w != 5) preload(make_line(9600 + w, 39), w, MesiE, pattern(make_line(9600 + w, 39)));
    end
    tm_lru[39] = 7'b0100001;
    if (plru_victim(tm_lru[39]) != 5) fail("test setup: pseudo-lru does not point at way 5");
    push_load(make_line(9700, 39), 0, 8'h00);
    start = cycle;
    while (tm_find(make_line(9700, 39)) < 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail("miss beside an open clean copy not installed");
    end
    if (tm_find(line) != 5) fail("line of an open clean copy evicted");
    hn_hold_acks = 1'b0;
    wait_idle(2000, "sent clean copy after an abort");
    if (stat_clean_acks != acks + 1) fail("sent clean copy did not complete");
    if (tm_state[39][5].mesi != MesiE) fail("clean acknowledge did not turn the line E");
    push_store(line, 0, 1'b0);
    wait_idle(2000, "plain store after the clean copy");
    if (tm_state[39][5].mesi != MesiM) fail("plain store not written");
    default_knobs();
  endtask

  // adl-sig: a dirty read-set victim leaves with WR_CLEAN and enters the signature
  task automatic test_sig_victim();
    int set = 40;
    int cleans;
    int inserts;
    int expect_way;
    line_t line;
    line_t victim;
    $display("[%s %0d] test_sig_victim", Name, cycle);
    busy_pct = 0;
    hold_pct = 0;
    tx_begin();
    for (int w = 0; w < NumWays; w++) begin
      line = make_line(9200 + w, set);
      preload(line, w, (w % 2 == 0) ? MesiM : MesiE, pattern(line) ^ {16{32'h2222_0000 + w}}, 1'b1);
    end
    tm_lru[set] = 7'b0001010;
    expect_way  = plru_victim(tm_lru[set]);
    if (expect_way % 2 != 0) fail("test setup: pseudo-lru does not point at a dirty way");
    victim  = make_line(9200 + expect_way, set);
    cleans  = stat_wr_cleans;
    inserts = stat_sig_inserts;
    @(posedge clk);
    push_load(make_line(9300, set), 0, 8'h00, 1'b1);
    wait_idle(2000, "dirty read-set victim");
    if (tm_find(make_line(9300, set)) != expect_way) fail("read-set victim not the pseudo-lru way");
    if (stat_wr_cleans != cleans + 1) fail("dirty read-set victim not written back with WR_CLEAN");
    if (stat_sig_inserts != inserts + 1) fail("read-set victim not inserted into the signature");
    if (hn_get(victim) != golden_get(victim)) fail("home node did not take the victim data");
    tx_commit();
    default_knobs();
  endtask

  // adl-sig: a read-set S line is the only victim left in its set, and the fill's tag read
  // is refused until the victim waits in its eviction cycle, as when snoop lookups hold
  // tag copy 1. The grant then comes in that cycle, while the read port still shows the
  // tags of the fill before, which was of another set.
  task automatic test_shared_victim_tags();
    int set = 41;
    int other = 42;
    int way = 5;
    int inserts;
    int aborts;
    int start;
    bit raced;
    bit inserted;
    line_t line;
    line_t victim;
    line_t inserted_line;
    $display("[%s %0d] test_shared_victim_tags", Name, cycle);
    busy_pct = 0;
    hold_pct = 0;
    push_load(make_line(9710, other), 0, 8'h00);
    wait_idle(2000, "fill of another set");

    tx_begin();
    for (int w = 0; w < NumWays; w++) begin
      line = make_line(9600 + w, set);
      if (w == way) begin
        preload(line, w, MesiS, pattern(line), 1'b1);
      end else begin
        preload(line, w, MesiM, pattern(line) ^ {16{32'h4444_0000 + w}}, 1'b0, 1'b1, pattern(line));
      end
    end
    victim = make_line(9600 + way, set);
    if (tm_held[way] == line_tag(victim)) begin
      fail("test setup: the read port already holds the victim's tag");
    end
    inserts     = stat_sig_inserts;
    aborts      = stat_capacity_aborts;
    tag_gnt_pct = 0;
    @(posedge clk);

    push_load(make_line(9650, set), 0, 8'h00, 1'b1);
    start = cycle;
    @(posedge clk);
    #1;
    while (!(dut.u_fill.victim_ready && (2'(dut.u_fill.phase_q) == 2'd0) && fill_tag_rd_req)) begin
      @(posedge clk);
      #1;
      if (cycle - start > 500) fail("test setup: the victim never waited for its tags");
    end
    tag_gnt_pct   = 100;
    raced         = 1'b0;
    inserted      = 1'b0;
    inserted_line = '0;
    while (!idle()) begin
      @(posedge clk);
      #1;
      if (fill_tag_rd_req && fill_tag_rd_gnt) begin
        raced |= dut.u_fill.victim_ready && (2'(dut.u_fill.phase_q) == 2'd0) &&
                 !dut.u_fill.fb_tag_read_q[dut.u_fill.victim_fb];
      end
      if (sig_insert_valid) begin
        inserted      = 1'b1;
        inserted_line = sig_insert_line;
      end
      if (cycle - start > 2000) fail("S victim with its tags read late did not finish");
    end
    repeat (4) @(posedge clk);
    if (!raced) fail("test setup: the tag read was not granted in the victim's eviction cycle");
    if (tm_find(make_line(9650, set)) != way) fail("fill not placed in the read-set S way");
    if (!inserted) fail("read-set S victim not inserted into the signature");
    if (inserted_line != victim) begin
      fail($sformatf("signature insert of line %h, expected the victim %h", inserted_line, victim));
    end
    if (stat_sig_inserts != inserts + 1) fail("not one signature insert for the S victim");
    if (stat_capacity_aborts != aborts || !tx_active) begin
      fail("S victim in the signature aborted the transaction");
    end
    tx_commit();
    default_knobs();
  endtask

  // the fabric outputs leave from registers: the checks of every cycle compare REQ and
  // DAT with the state marked sent one edge earlier, and snoop beats one cycle late
  task automatic test_output_regs();
    int beats;
    int writebacks;
    $display("[%s %0d] test_output_regs", Name, cycle);
    beats       = stat_snoop_beats;
    writebacks  = stat_writebacks;
    snp_dat_pct = 40;
    for (int w = 0; w < NumWays; w++) begin
      preload(make_line(9400 + w, 44), w, MesiM, pattern(make_line(9400 + w, 44)) ^ {16{32'h1111_0000}});
    end
    @(posedge clk);
    for (int i = 0; i < 6; i++) push_load(make_line(9500 + i, 44), i, 8'h00);
    wait_idle(3000, "output registers");
    if (stat_snoop_beats - beats < 5) fail("too few snoop beats for the register check");
    if (stat_writebacks - writebacks < 4) fail("too few write-backs for the register check");
    default_knobs();
  endtask

  // A load of a line whose errored mshr is acknowledged but still owes an answer waits
  // behind that mshr. The free of an unrelated mshr must not release it.
  task automatic test_blocked_miss();
    line_t line = make_line(7200, 25);
    line_t other = make_line(7201, 26);
    int start;
    int first;
    int reads;
    int count;
    int errors;
    $display("[%s %0d] test_blocked_miss", Name, cycle);
    busy_pct     = 0;
    hold_pct     = 0;
    fill_rsp_pct = 0;
    hn_error_pct = 100;
    errors       = stat_errors;
    reads        = req_log.size();

    // errored fill, COMP_ACK taken, one answer on offer and one still in the pool
    push_load(line, 0, 8'h00);
    push_load(line, 2, 8'h00);
    start = cycle;
    while (read_id_of(
        line
    ) < 0) begin
      @(posedge clk);
      if (cycle - start > 200) fail("read of the errored line not sent");
    end
    first = read_id_of(line);
    while (hn_id_busy[first]) begin
      @(posedge clk);
      if (cycle - start > 500) fail("errored fill not acknowledged");
    end
    hn_error_pct = 0;
    if (loads_out != 2) fail("test setup: a load of the errored fill was answered");

    // third load of the line queues behind the held mshr
    push_load(line, 1, 8'h00);
    repeat (10) @(posedge clk);
    if (loads_out != 3) fail("test setup: the third load did not reach the unit");

    // an unrelated store miss allocates, fills, drains and is freed meanwhile
    push_store(other, 0);
    start = cycle;
    while ((store_queue.size() > 0) || (store_buffer.size() > 0) || (read_id_of(
        other
    ) >= 0)) begin
      @(posedge clk);
      if (cycle - start > 1000) fail("unrelated store miss did not finish");
    end
    repeat (20) @(posedge clk);
    if (int'(mshr_busy) != 1) fail("an mshr besides the held one is allocated");
    count = 0;
    for (int i = reads; i < req_log.size(); i++) count += int'(req_log[i] == line);
    if (count != 1) fail("line read again while its mshr is held");

    // answering the first loads frees the mshr, the queued load then reads the line again
    fill_rsp_pct = 80;
    wait_idle(2000, "blocked miss");
    if (stat_errors - errors != 2) fail("only the first two loads should see the fill error");
    count = 0;
    for (int i = reads; i < req_log.size(); i++) count += int'(req_log[i] == line);
    if (count != 2) fail($sformatf("%0d reads of the line, expected 2", count));
    default_knobs();
  endtask

  // reset in the middle of traffic, then traffic again from the first cycle
  task automatic test_reset();
    $display("[%s %0d] test_reset", Name, cycle);
    for (int i = 0; i < 30; i++) push_load(make_line(3000 + i, i), i % 8, 8'h00);
    for (int i = 0; i < 6; i++) push_store(make_line(3100 + i, i), i % 4);
    repeat (25) @(posedge clk);
    do_reset(2);
    for (int i = 0; i < 20; i++) push_load(make_line(3200 + i, i), i % 8, 8'h00);
    for (int i = 0; i < 6; i++) push_store(make_line(3300 + i, i + 20), i % 4);
    wait_idle(5000, "after reset");
  endtask

  // one load a cycle, each to the next line, 40-cycle home node
  task automatic test_streaming();
    real internal;
    real fabric;
    $display("[%s %0d] test_streaming", Name, cycle);
    hn_latency        = 40;
    hn_latency_jitter = 0;
    hn_credit_delay   = 1;
    tag_gnt_pct       = 100;
    data_gnt_pct      = 100;
    comp_ack_pct      = 100;
    fill_rsp_pct      = 100;
    busy_pct          = 0;
    hold_pct          = 0;
    snp_dat_pct       = 0;
    wb_read_pct       = 0;
    for (int i = 0; i < 600; i++) push_load(make_line(5000 + i / NumSets, i % NumSets), 0, 8'h00);
    repeat (100) @(posedge clk);
    busy_sum_internal = 0;
    busy_sum_fabric   = 0;
    busy_samples      = 0;
    gap_sum           = 0;
    gap_count         = 0;
    busy_measure      = 1'b1;
    repeat (2000) @(posedge clk);
    busy_measure = 1'b0;
    internal = real'(busy_sum_internal) / real'(busy_samples);
    fabric = real'(busy_sum_fabric) / real'(busy_samples);
    $display("[%s] streaming: mshrs allocated %0.2f, reads in flight on the fabric %0.2f", Name, internal,
             fabric);
    $display("[%s] streaming: fill to next read of the same mshr %0.2f cycles", Name,
             real'(gap_sum) / real'(gap_count));
    if (load_queue.size() == 0) fail("streaming run ended before the measurement window");
    if (internal < real'(MshrNum - 1)) fail("fewer than all but one mshr busy on the streaming pattern");
    wait_idle(20000, "streaming");
    default_knobs();
  endtask

  int unsigned seed;

  initial begin
    done_o           = 1'b0;
    cycle            = 0;
    hn_req_depth     = 4;
    hn_dat_wb_depth  = 2;
    hn_dat_snp_depth = 2;
    tx_abort_req     = 1'b0;
    snp_miss_line    = '0;
    snp_wb_rd_id     = '0;
    snp_wb_hold      = '0;
    snp_dat          = '0;
    dr_d1_line       = '0;
    dr_clean_line    = '0;
    dr_clean_way     = '0;
    busy_measure     = 1'b0;
    store_serial     = 0;
    stat_loads       = 0;
    stat_hits        = 0;
    stat_stores      = 0;
    stat_writebacks  = 0;
    stat_errors      = 0;
    stat_drops       = 0;
    stat_upgrades    = 0;
    stat_snoop_beats = 0;
    stat_wb_reads    = 0;
    stat_fills       = 0;
    stat_hold_cycles = 0;
    stat_held_acks   = 0;
    stat_free_acks   = 0;
    stat_aborts          = 0;
    stat_capacity_aborts = 0;
    stat_error_aborts    = 0;
    stat_capacity_requests = 0;
    stat_copies          = 0;
    stat_copy_drops      = 0;
    stat_clean_acks      = 0;
    stat_wr_cleans       = 0;
    stat_sig_inserts     = 0;
    stat_busy_cycles     = 0;
    stat_r_victims       = 0;
    stat_held_loads      = 0;
    stat_late_r_victims  = 0;
    stat_lost_r          = 0;
    for (int w = 0; w < NumWays; w++) begin
      for (int r = 0; r < DataMacroWords; r++) dm[w][r] = '0;
    end
    for (int w = 0; w < NumWays; w++) tm_held[w] = '0;
    dm_rdata = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 20240917;
    void'($urandom(seed + SeedOffset));
    $display("[%s] seed %0d, %0d mshrs, %0d write-back entries, %0d fill buffers, %0d load-wait entries, %0d overlays, signature %0b",
             Name, seed, MshrNum, WbNum, Cfg.FillBufferEntries, PoolNum, OverlayNum, SigEnable);
    default_knobs();
    do_reset(3);
    test_merge();
    test_pool_full();
    test_mshr_full();
    test_dirty_victim();
    test_writeback_hold();
    test_upgrade();
    test_fill_error();
    test_join_unique();
    test_upgrade_race();
    test_comp_ack_hold();
    test_random(600, 300);
    test_tx();
    test_tx_store();
    test_victim_avoid();
    test_capacity_abort();
    test_victim_hold();
    test_tx_fill_error();
    test_read_set_error();
    test_late_mark();
    test_victim_touch();
    test_clean_copy();
    if (SigEnable) test_sig_victim();
    if (SigEnable) test_shared_victim_tags();
    test_output_regs();
    // the held errored fill would take the only fill buffer from the unrelated miss
    if (Cfg.FillBufferEntries >= 2) begin
      test_blocked_miss();
    end else begin
      $display("[%s] test_blocked_miss left out: it needs two fill buffers", Name);
    end
    test_reset();
    hn_req_depth = 8;
    do_reset(1);
    test_streaming();
    $display("[%s] loads %0d hits %0d stores %0d fills %0d write-backs %0d upgrades %0d errors %0d",
             Name, stat_loads, stat_hits, stat_stores, stat_fills, stat_writebacks, stat_upgrades,
             stat_errors);
    $display("[%s] dropped stores %0d snoop beats %0d snoop write-back reads %0d", Name, stat_drops,
             stat_snoop_beats, stat_wb_reads);
    $display("[%s] COMP_ACK of E grants %0d, of S grants and errors %0d, cycles held for stores %0d",
             Name, stat_held_acks, stat_free_acks, stat_hold_cycles);
    $display("[%s] aborts %0d (capacity %0d, fill error %0d), clean copies %0d (dropped %0d, acknowledged %0d), WR_CLEAN %0d, signature inserts %0d, read-set victims %0d, busy drains %0d",
             Name, stat_aborts, stat_capacity_aborts, stat_error_aborts, stat_copies, stat_copy_drops,
             stat_clean_acks, stat_wr_cleans, stat_sig_inserts, stat_r_victims, stat_busy_cycles);
    $display("[%s] loads held by a fill access %0d, second tag writes for a late mark %0d, victims with late R %0d",
             Name, stat_held_loads, stat_lost_r, stat_late_r_victims);
    if ((stat_writebacks == 0) || (stat_upgrades == 0) || (stat_snoop_beats == 0) ||
        (stat_wb_reads == 0) || (stat_hold_cycles == 0) || (stat_free_acks == 0) ||
        (stat_copies == 0) || (stat_copy_drops == 0) || (stat_clean_acks == 0) ||
        (stat_error_aborts == 0) || (stat_capacity_aborts == 0) || (stat_busy_cycles == 0) ||
        (SigEnable && (stat_sig_inserts == 0 || stat_r_victims == 0))) begin
      fail("a traffic class was never exercised");
    end
    $display("[%s] bench passed", Name);
    done_o = 1'b1;
  end

  initial begin
    #50_000_000;
    fail("global watchdog");
  end

endmodule

// The unit is run in the base and sig builds and in configurations at the edges of the
// legal range. Benches selects them (bit 0 base, 1 sig, 2 small, 3 odd sizes, 4 wide).
module tb_miss #(
    parameter int unsigned Benches = 31
);

  logic [4:0] done;

  if (Benches[0]) begin : gen_base
    tb_miss_bench #(.Name("base")) u_bench (.done_o(done[0]));
  end else begin : gen_no_base
    assign done[0] = 1'b1;
  end

  if (Benches[1]) begin : gen_sig
    tb_miss_bench #(
        .Name("sig"),
        .SigEnable(1'b1),
        .SeedOffset(1)
    ) u_bench (
        .done_o(done[1])
    );
  end else begin : gen_no_sig
    assign done[1] = 1'b1;
  end

  if (Benches[2]) begin : gen_small
    tb_miss_bench #(
        .Name("small"),
        .MshrEntries(2),
        .WriteBackEntries(2),
        .FillBufferEntries(1),
        .LoadWaitEntries(4),
        .OverlayEntries(2),
        .SeedOffset(2)
    ) u_bench (
        .done_o(done[2])
    );
  end else begin : gen_no_small
    assign done[2] = 1'b1;
  end

  if (Benches[3]) begin : gen_odd
    tb_miss_bench #(
        .Name("odd"),
        .MshrEntries(5),
        .WriteBackEntries(3),
        .FillBufferEntries(3),
        .LoadWaitEntries(12),
        .OverlayEntries(3),
        .SigEnable(1'b1),
        .SeedOffset(3)
    ) u_bench (
        .done_o(done[3])
    );
  end else begin : gen_no_odd
    assign done[3] = 1'b1;
  end

  if (Benches[4]) begin : gen_wide
    tb_miss_bench #(
        .Name("wide"),
        .MshrEntries(16),
        .WriteBackEntries(16),
        .FillBufferEntries(4),
        .LoadWaitEntries(64),
        .OverlayEntries(8),
        .SeedOffset(4)
    ) u_bench (
        .done_o(done[4])
    );
  end else begin : gen_no_wide
    assign done[4] = 1'b1;
  end

  initial begin
    wait (&done);
    $display("TEST PASSED: tb_miss");
    $finish;
  end

endmodule
