module fv_cover (
    input logic rst_ni,
    input logic cond_i
);

  always_comb begin
    if (rst_ni) begin
      cover (cond_i);
    end
  end

endmodule
