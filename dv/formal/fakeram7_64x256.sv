// Formal stand-in for the tag macro. It stores one word only, at an address
// the solver picks at the start, and a read of any other word returns
// arbitrary data. The harness states its properties for the stored word, so
// the proof covers every set. The address is a flop without reset that keeps
// its value, and the undriven other_word becomes a free input in the proof.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [  5:0] watch_addr;
  wire  [255:0] other_word;
  logic [255:0] word_q;

  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
    if (ce_in && we_in && addr_in == watch_addr) begin
      word_q <= wd_in;
    end
    if (ce_in && !we_in && addr_in == watch_addr) begin
      rd_out <= word_q;
    end else begin
      rd_out <= other_word;
    end
  end

endmodule
