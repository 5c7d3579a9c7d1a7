module adl_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  // assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("reset output released while the reset input is asserted");

  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni))
  else $error("reset output released without a synchronizer cycle");

endmodule
