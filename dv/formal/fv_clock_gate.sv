// Formal stand-in for the clock gate. It passes every edge, so the read and
// write sets are never gated and the gate enable is checked in simulation
// only.
module adl_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  assign clk_o = clk_i;

endmodule
