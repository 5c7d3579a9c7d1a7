module adl_data
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // load read
    input  logic                          ld_data_req_i,
    input  logic [          WayWidth-1:0] ld_data_way_i,
    input  logic [DataMacroAddrWidth-1:0] ld_data_row_i,
    output logic                          ld_data_gnt_o,
    output logic [           RowBits-1:0] ld_data_rdata_o,
    input  logic                          ld_data_urgent_i,

    // drain read and write
    input  logic                          dr_data_rd_req_i,
    input  logic [          WayWidth-1:0] dr_data_rd_way_i,
    input  logic [DataMacroAddrWidth-1:0] dr_data_rd_row_i,
    input  logic                          dr_data_urgent_i,
    input  logic                          dr_data_pressure_i,
    output logic                          dr_data_rd_gnt_o,
    output logic [           RowBits-1:0] dr_data_rdata_o,
    input  logic                          dr_data_wr_req_i,
    input  logic [          WayWidth-1:0] dr_data_wr_way_i,
    input  logic [DataMacroAddrWidth-1:0] dr_data_wr_row_i,
    input  logic [           RowBits-1:0] dr_data_wdata_i,
    output logic                          dr_data_wr_gnt_o,

    // fill and victim engine
    input  logic                          fill_data_req_i,
    input  logic                          fill_data_we_i,
    input  logic [          WayWidth-1:0] fill_data_way_i,
    input  logic [DataMacroAddrWidth-1:0] fill_data_row_i,
    input  logic [           RowBits-1:0] fill_data_wdata_i,
    output logic                          fill_data_gnt_o,
    output logic [           RowBits-1:0] fill_data_rdata_o,

    // snoop read
    input  logic                          snp_data_req_i,
    input  logic [          WayWidth-1:0] snp_data_way_i,
    input  logic [DataMacroAddrWidth-1:0] snp_data_row_i,
    output logic [           RowBits-1:0] snp_data_rdata_o,

    output logic [NumWays-1:0] data_enables_o
);

  typedef logic [DataMacroAddrWidth-1:0] row_addr_t;
  typedef logic [RowBits-1:0] row_data_t;

  if (Cfg.Sets != NumSets || Cfg.Ways != NumWays || Cfg.LineBytes != LineBytes) begin : gen_bad_cfg
    $error("adl_data: configuration does not match the package geometry");
  end

  row_data_t [ NumWays-1:0] macro_rdata;

  // Row buffer. A macro read by the load or the drain is captured in the
  // following cycle, when the macro output is valid, and until then the view
  // of the buffer is that output itself.
  logic                     rb_valid_q;
  logic      [WayWidth-1:0] rb_way_q;
  row_addr_t                rb_row_q;
  row_data_t                rb_data_q;
  logic                     capture_valid_q;
  logic      [WayWidth-1:0] capture_way_q;
  row_addr_t                capture_row_q;
  logic                     view_valid;
  logic      [WayWidth-1:0] view_way;
  row_addr_t                view_row;
  row_data_t                view_data;

  assign view_valid = capture_valid_q | rb_valid_q;
  assign view_way   = capture_valid_q ? capture_way_q : rb_way_q;
  assign view_row   = capture_valid_q ? capture_row_q : rb_row_q;
  assign view_data  = capture_valid_q ? macro_rdata[capture_way_q] : rb_data_q;

  // The row compare and the buffered way are decoded ahead of the load way,
  // which comes from the tag compare of the same cycle and passes through a
  // decode and an and only.
  logic               ld_rb_row;
  logic               dr_rb_row;
  logic [NumWays-1:0] view_ways;
  logic               ld_rb_hit;
  logic               dr_rb_hit;

  assign ld_rb_row = view_valid && ld_data_row_i == view_row;
  assign dr_rb_row = view_valid && dr_data_rd_row_i == view_row;
  assign view_ways = NumWays'(1) << view_way;
  assign ld_rb_hit = ld_data_req_i && ld_rb_row && ld_data_way_i == view_way;
  assign dr_rb_hit = dr_data_rd_req_i && dr_rb_row && dr_data_rd_way_i == view_way;

  // per-way requests
  logic [NumWays-1:0] snp_on;
  logic [NumWays-1:0] fill_on;
  logic [NumWays-1:0] ld_on;
  logic [NumWays-1:0] dr_wr_on;
  logic [NumWays-1:0] dr_rd_on;

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      snp_on[way] = snp_data_req_i && snp_data_way_i == WayWidth'(way);
      fill_on[way] = fill_data_req_i && fill_data_way_i == WayWidth'(way);
      ld_on[way] = ld_data_req_i && !(ld_rb_row && view_ways[way]) &&
                   ld_data_way_i == WayWidth'(way);
      dr_wr_on[way] = dr_data_wr_req_i && dr_data_wr_way_i == WayWidth'(way);
      dr_rd_on[way] = dr_data_rd_req_i && !(dr_rb_row && view_ways[way]) &&
                      dr_data_rd_way_i == WayWidth'(way);
    end
  end

  // per-way arbitration
  // Occupancy alone puts the drain ahead of the load only until the load has
  // lost twice, so a store stream cannot hold a load in C1.
  logic               drain_first;
  logic [NumWays-1:0] fill_win;
  logic [NumWays-1:0] ld_win;
  logic [NumWays-1:0] dr_wr_win;
  logic [NumWays-1:0] dr_rd_win;
  logic [NumWays-1:0] snoop_or_fill;

  assign drain_first = dr_data_urgent_i | (dr_data_pressure_i & ~ld_data_urgent_i);
  assign snoop_or_fill = snp_on | fill_on;
  assign fill_win = fill_on & ~snp_on;
  assign ld_win = ld_on & ~snoop_or_fill & ~({NumWays{drain_first}} & (dr_wr_on | dr_rd_on));
  assign dr_wr_win = dr_wr_on & ~snoop_or_fill & ~({NumWays{~drain_first}} & ld_on);
  assign dr_rd_win = dr_rd_on & ~snoop_or_fill & ~({NumWays{~drain_first}} & ld_on) & ~dr_wr_on;

  assign ld_data_gnt_o = ld_rb_hit | (|ld_win);
  assign dr_data_rd_gnt_o = dr_rb_hit | (|dr_rd_win);
  assign dr_data_wr_gnt_o = |dr_wr_win;
  assign fill_data_gnt_o = |fill_win;

  // macros, with the load address selected last because its way arrives late
  logic      [NumWays-1:0] macro_req;
  logic      [NumWays-1:0] macro_we;
  row_addr_t [NumWays-1:0] macro_addr;
  row_data_t [NumWays-1:0] macro_wdata;

  for (genvar way = 0; way < NumWays; way++) begin : gen_way
    row_addr_t other_addr;

    always_comb begin
      if (snp_on[way]) begin
        other_addr = snp_data_row_i;
      end else if (fill_on[way]) begin
        other_addr = fill_data_row_i;
      end else if (dr_wr_on[way]) begin
        other_addr = dr_data_wr_row_i;
      end else begin
        other_addr = dr_data_rd_row_i;
      end
    end

    assign macro_req[way] = snp_on[way] | fill_on[way] | ld_on[way] | dr_wr_on[way] | dr_rd_on[way];
    assign macro_we[way] = fill_win[way] ? fill_data_we_i : dr_wr_win[way];
    assign macro_addr[way] = ld_win[way] ? ld_data_row_i : other_addr;
    assign macro_wdata[way] = fill_on[way] ? fill_data_wdata_i : dr_data_wdata_i;

    adl_sram_1rw #(
        .Words(DataMacroWords),
        .Bits (RowBits)
    ) u_macro (
        .clk_i  (clk_i),
        .req_i  (macro_req[way]),
        .we_i   (macro_we[way]),
        .addr_i (macro_addr[way]),
        .wdata_i(macro_wdata[way]),
        .rdata_o(macro_rdata[way])
    );
  end

  assign data_enables_o = macro_req;

  // row buffer update
  logic                     capture_valid_d;
  logic      [WayWidth-1:0] capture_way_d;
  row_addr_t                capture_row_d;
  logic                     rb_write_hit;
  logic                     rb_fill_hit;

  assign capture_valid_d = |ld_win | |dr_rd_win;
  assign capture_way_d = |ld_win ? ld_data_way_i : dr_data_rd_way_i;
  assign capture_row_d = |ld_win ? ld_data_row_i : dr_data_rd_row_i;
  assign rb_write_hit = view_valid && |dr_wr_win && dr_data_wr_way_i == view_way &&
                        dr_data_wr_row_i == view_row;
  assign rb_fill_hit = view_valid && |fill_win && fill_data_we_i && fill_data_way_i == view_way &&
                       fill_data_row_i[DataMacroAddrWidth-1:RowSelWidth] ==
                       view_row[DataMacroAddrWidth-1:RowSelWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_way_q <= '0;
      capture_row_q <= '0;
      rb_valid_q <= 1'b0;
      rb_way_q <= '0;
      rb_row_q <= '0;
    end else begin
      capture_valid_q <= capture_valid_d;
      if (capture_valid_d) begin
        capture_way_q <= capture_way_d;
        capture_row_q <= capture_row_d;
      end
      rb_valid_q <= view_valid & ~rb_fill_hit;
      rb_way_q   <= view_way;
      rb_row_q   <= view_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_write_hit) begin
      rb_data_q <= dr_data_wdata_i;
    end else if (capture_valid_q) begin
      rb_data_q <= view_data;
    end
  end

  // read returns
  logic                     ld_from_rb_q;
  logic      [WayWidth-1:0] ld_way_q;
  logic                     dr_from_rb_q;
  logic      [WayWidth-1:0] dr_way_q;
  logic      [WayWidth-1:0] fill_way_q;
  logic      [WayWidth-1:0] snp_way_q;
  row_data_t                rb_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_from_rb_q <= 1'b0;
      ld_way_q <= '0;
      dr_from_rb_q <= 1'b0;
      dr_way_q <= '0;
      fill_way_q <= '0;
      snp_way_q <= '0;
    end else begin
      ld_from_rb_q <= ld_rb_hit;
      ld_way_q <= ld_data_way_i;
      dr_from_rb_q <= dr_rb_hit;
      dr_way_q <= dr_data_rd_way_i;
      fill_way_q <= fill_data_way_i;
      snp_way_q <= snp_data_way_i;
    end
  end

  // a buffer hit returns the row as it was before any write of the same cycle
  always_ff @(posedge clk_i) begin
    if (ld_rb_hit || dr_rb_hit) begin
      rb_read_q <= view_data;
    end
  end

  assign ld_data_rdata_o   = ld_from_rb_q ? rb_read_q : macro_rdata[ld_way_q];
  assign dr_data_rdata_o   = dr_from_rb_q ? rb_read_q : macro_rdata[dr_way_q];
  assign fill_data_rdata_o = macro_rdata[fill_way_q];
  assign snp_data_rdata_o  = macro_rdata[snp_way_q];

  // assertions
  for (genvar way = 0; way < NumWays; way++) begin : gen_way_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {snp_on[way], fill_win[way], ld_win[way], dr_wr_win[way], dr_rd_win[way]}
    ))
    else $error("data macro %0d given to two clients", way);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     macro_req[way] |->
                     snp_on[way] || fill_win[way] || ld_win[way] || dr_wr_win[way] ||
                     dr_rd_win[way])
    else $error("data macro %0d enabled without a winner", way);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_data_req_i |-> !$isunknown(
      {ld_data_way_i, ld_data_row_i}
  ))
  else $error("load read with an unknown way or row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_data_rd_req_i |-> !$isunknown(
      {dr_data_rd_way_i, dr_data_rd_row_i}
  ))
  else $error("drain read with an unknown way or row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_data_wr_req_i |-> !$isunknown(
      {dr_data_wr_way_i, dr_data_wr_row_i}
  ))
  else $error("drain write with an unknown way or row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_data_req_i |-> !$isunknown(
      {fill_data_we_i, fill_data_way_i, fill_data_row_i}
  ))
  else $error("fill access with an unknown way or row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_data_req_i |-> !$isunknown(
      {snp_data_way_i, snp_data_row_i}
  ))
  else $error("snoop read with an unknown way or row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ld_rb_hit && (|ld_on)))
  else $error("load served by the row buffer and a macro");

  a_urgent_load_over_pressure :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ld_data_req_i && ld_data_urgent_i && !dr_data_urgent_i &&
                   !snoop_or_fill[ld_data_way_i] |-> ld_data_gnt_o)
  else $error("urgent load lost its way to a drain that is not urgent");

  a_urgent_drain_over_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dr_data_urgent_i && ld_on[dr_data_wr_way_i] && dr_wr_on[dr_data_wr_way_i] &&
                   !snoop_or_fill[dr_data_wr_way_i] |-> dr_data_wr_gnt_o && !ld_data_gnt_o)
  else $error("urgent drain write lost its way to a load");

  a_urgency_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dr_data_urgent_i, dr_data_pressure_i, ld_data_urgent_i}
  ))
  else $error("urgency unknown");

  // load against drain
  c_pressure_over_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dr_data_pressure_i && !dr_data_urgent_i && !ld_data_urgent_i &&
    |((dr_wr_win | dr_rd_win) & ld_on));

  c_urgent_load_over_pressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dr_data_pressure_i && !dr_data_urgent_i && ld_data_urgent_i &&
    |(ld_win & (dr_wr_on | dr_rd_on)));

  c_urgent_drain_over_urgent_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dr_data_urgent_i && ld_data_urgent_i && |((dr_wr_win | dr_rd_win) & ld_on));

  // row buffer
  c_rb_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ld_rb_hit);

  c_rb_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dr_rb_hit);

  c_rb_fill_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rb_fill_hit);

endmodule
