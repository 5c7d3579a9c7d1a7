module fv_assert (
    input logic rst_ni,
    input logic cond_i
);

  always_comb begin
    if (rst_ni) begin
      assert (cond_i);
    end
  end

endmodule
