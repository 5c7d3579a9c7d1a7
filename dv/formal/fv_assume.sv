module fv_assume (
    input logic cond_i
);

  always_comb begin
    assume (cond_i);
  end

endmodule
