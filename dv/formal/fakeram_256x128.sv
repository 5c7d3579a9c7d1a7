// Formal stand-in for the data macro. Every read returns arbitrary data,
// because no proof that uses it depends on line contents. The undriven
// any_word becomes a free input in the proof.
module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  wire [127:0] any_word;

  always_ff @(posedge clk) begin
    rd_out <= any_word;
  end

endmodule
