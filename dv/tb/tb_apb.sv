module tb_apb
  import adl_pkg::*;
  import tb_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  output logic                    psel_o,
  output logic                    penable_o,
  output logic                    pwrite_o,
  output logic [ApbAddrWidth-1:0] paddr_o,
  output logic [ApbDataWidth-1:0] pwdata_o,
  input  logic [ApbDataWidth-1:0] prdata_i,
  input  logic                    pready_i,
  input  logic                    pslverr_i
);

  localparam int unsigned MaxWait = 16;

  int unsigned last_wait = 0;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
  end

  // setup phase, then access phase until pready, with no wait state expected
  task automatic access(input bit write, input logic [ApbAddrWidth-1:0] address,
                        input logic [ApbDataWidth-1:0] write_data, output logic [ApbDataWidth-1:0] read_data,
                        output bit error);
    @(posedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= address;
    pwdata_o <= write_data;
    @(posedge clk_i);
    penable_o <= 1'b1;
    last_wait = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i || last_wait == MaxWait) break;
      last_wait++;
    end
    read_data = prdata_i;
    error = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    if (!rst_ni) fail("APB access during reset");
    if (!pready_i) fail($sformatf("APB access to 0x%03h never completed", address));
    if (last_wait != 0) fail($sformatf("APB access to 0x%03h took %0d wait states", address, last_wait));
    progress++;
  endtask

  task automatic read(input logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] read_data,
                      output bit error);
    access(1'b0, address, '0, read_data, error);
  endtask

  task automatic write(input logic [ApbAddrWidth-1:0] address, input logic [ApbDataWidth-1:0] write_data,
                       output bit error);
    logic [ApbDataWidth-1:0] unused;
    access(1'b1, address, write_data, unused, error);
  endtask

endmodule
