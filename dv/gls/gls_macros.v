// The storage has no initial value, so every word starts unknown. An unknown
// enable, or an enabled access with an unknown address or write enable, makes
// the whole array unknown and is counted in gls_tb.macro_faults.

module fakeram_256x128 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [127:0] wd_in,
    output reg [127:0] rd_out
);

  reg [127:0] mem[0:255];
  integer word;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {128{1'bx}};
    end else if (ce_in !== 1'b1 || ^{we_in, addr_in} === 1'bx) begin
      for (word = 0; word < 256; word = word + 1) mem[word] <= {128{1'bx}};
      rd_out <= {128{1'bx}};
      gls_tb.macro_fault($sformatf("%m ce %b we %b addr %h", ce_in, we_in, addr_in));
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {128{1'bx}};
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_64x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  5:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:63];
  integer word;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {256{1'bx}};
    end else if (ce_in !== 1'b1 || ^{we_in, addr_in} === 1'bx) begin
      for (word = 0; word < 64; word = word + 1) mem[word] <= {256{1'bx}};
      rd_out <= {256{1'bx}};
      gls_tb.macro_fault($sformatf("%m ce %b we %b addr %h", ce_in, we_in, addr_in));
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {256{1'bx}};
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
