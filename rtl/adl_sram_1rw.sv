module adl_sram_1rw #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 128,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [     Bits-1:0] wdata_i,
    output logic [     Bits-1:0] rdata_o
);

  if (Words == 256 && Bits == 128) begin : gen_256x128
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Words == 64 && Bits == 256) begin : gen_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : gen_no_macro
    $error("adl_sram_1rw: no macro of %0d words by %0d bits", Words, Bits);
  end

  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("macro access with an unknown address or write enable");

endmodule
