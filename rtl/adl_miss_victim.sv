module adl_miss_victim
  import adl_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlBaseCfg
) (
    input  logic            [WayWidth-1:0] start_way_i,
    input  adl_line_state_t [ NumWays-1:0] state_i,
    input  logic            [ LruBits-1:0] lru_i,
    input  logic            [ NumWays-1:0] excluded_i,
    output logic                           found_o,
    output logic            [WayWidth-1:0] way_o,
    output logic                           capacity_o
);

  localparam int unsigned TreeNodes = 2 * NumWays - 1;

  // tree pseudo-lru restricted to a mask: node n has children 2n+1 and 2n+2,
  // the ways are the leaves, and a set bit points at the older upper subtree
  function automatic logic [WayWidth-1:0] lru_pick(input logic [LruBits-1:0] lru,
                                                   input logic [NumWays-1:0] mask);
    logic        [TreeNodes-1:0] has;
    int unsigned                 node;
    logic                        upper;
    for (int w = 0; w < NumWays; w++) begin
      has[LruBits+w] = mask[w];
    end
    for (int n = LruBits - 1; n >= 0; n--) begin
      has[n] = has[2*n+1] | has[2*n+2];
    end
    node = 0;
    for (int level = 0; level < WayWidth; level++) begin
      upper = lru[node];
      if (upper && !has[2*node+2]) upper = 1'b0;
      if (!upper && !has[2*node+1]) upper = 1'b1;
      node = 2 * node + 1 + int'(upper);
    end
    lru_pick = WayWidth'(node - LruBits);
  endfunction

  // first way of the mask at or above start, wrapping
  function automatic logic [WayWidth-1:0] rotate_pick(input logic [WayWidth-1:0] start,
                                                      input logic [NumWays-1:0] mask);
    logic [WayWidth-1:0] way;
    rotate_pick = start;
    for (int i = NumWays - 1; i >= 0; i--) begin
      way = start + WayWidth'(i);
      if (mask[way]) rotate_pick = way;
    end
  endfunction

  logic [NumWays-1:0] candidate;
  logic [NumWays-1:0] invalid;
  logic [NumWays-1:0] plain;
  logic [NumWays-1:0] read_only;
  logic [NumWays-1:0] marked;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      candidate[w] = !excluded_i[w];
      invalid[w] = candidate[w] && (state_i[w].mesi == MesiI);
      plain[w] = candidate[w] && (state_i[w].mesi != MesiI) && !state_i[w].r && !state_i[w].w;
      read_only[w] = candidate[w] && (state_i[w].mesi != MesiI) && state_i[w].r && !state_i[w].w &&
                     Cfg.SigEnable;
      marked[w] = candidate[w] && (state_i[w].mesi != MesiI) && (state_i[w].r || state_i[w].w);
    end
  end

  always_comb begin
    found_o    = 1'b1;
    capacity_o = 1'b0;
    if (|invalid) begin
      way_o = rotate_pick(start_way_i, invalid);
    end else if (|plain) begin
      way_o = lru_pick(lru_i, plain);
    end else if (|read_only) begin
      way_o = lru_pick(lru_i, read_only);
    end else begin
      way_o      = '0;
      found_o    = 1'b0;
      capacity_o = |marked;
    end
  end

endmodule
