module adl_sig
  import adl_pkg::*;
  import adl_sig_h3_pkg::*;
#(
    parameter adl_cfg_t Cfg = AdlSigCfg
) (
    input  logic                     clk_i,
    // the assertions read the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     insert_valid_i,
    input  logic [LineAddrWidth-1:0] insert_line_i,
    input  logic                     probe_valid_i,
    input  logic [LineAddrWidth-1:0] probe_line_i,
    output logic                     probe_hit_o,
    input  logic                     clear_i
);

  localparam int unsigned Banks = Cfg.SigHashes;
  localparam int unsigned BankBits = Cfg.SigBits / Cfg.SigHashes;
  localparam int unsigned IndexW = $clog2(BankBits);

  // the generated matrices fix the geometry
  if (Banks != SigH3Hashes || IndexW != SigH3IndexWidth || LineAddrWidth != SigH3KeyWidth ||
      BankBits != 2 ** IndexW) begin : gen_geometry_check
    $error("signature geometry does not match the generated H3 matrices");
  end

  function automatic logic [IndexW-1:0] h3(input int unsigned bank,
                                           input logic [LineAddrWidth-1:0] line);
    logic [IndexW-1:0] index;
    index = '0;
    for (int unsigned k = 0; k < LineAddrWidth; k++) begin
      if (line[k]) begin
        index ^= SigH3Matrix[bank][k];
      end
    end
    return index;
  endfunction

  logic [Banks-1:0][BankBits-1:0] bits_q;
  logic [Banks-1:0][  IndexW-1:0] insert_index;
  logic [Banks-1:0][  IndexW-1:0] probe_index;
  logic [Banks-1:0]               probe_bits;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      insert_index[b] = h3(b, insert_line_i);
      probe_index[b]  = h3(b, probe_line_i);
      probe_bits[b]   = bits_q[b][probe_index[b]];
    end
  end

  // The probe is taken with the snoop's accept and answered from flops in S1,
  // so the hash and the bank read stay inside this unit. An insert of the
  // same cycle is bypassed and a clear zeroes the answer, which gives the
  // bits as they are after the edge.
  logic [Banks-1:0] probe_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_bits_q <= '0;
    end else if (!probe_valid_i || clear_i) begin
      probe_bits_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        probe_bits_q[b] <= probe_bits[b] || (insert_valid_i && insert_index[b] == probe_index[b]);
      end
    end
  end

  assign probe_hit_o = &probe_bits_q;

  // an insert in the clear cycle belongs to the transaction that ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else if (clear_i) begin
      bits_q <= '0;
    end else if (insert_valid_i) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        bits_q[b][insert_index[b]] <= 1'b1;
      end
    end
  end

  // assertions
  for (genvar b = 0; b < Banks; b++) begin : gen_bank_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert_valid_i && !clear_i |=> bits_q[b][$past(
        insert_index[b]
    )])
    else $error("signature insert lost in bank %0d", b);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> bits_q == '0)
  else $error("signature not empty after a clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> (bits_q & $past(
      bits_q
  )) == $past(
      bits_q
  ))
  else $error("signature bit dropped without a clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_valid_i && !clear_i && probe_valid_i && probe_line_i == insert_line_i |=> probe_hit_o)
  else $error("probe misses a line inserted in its own cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !probe_hit_o)
  else $error("probe hit after a clear");

endmodule
