// Stands in for the RTL top in the Verilator netlist build, so that tb_top
// instantiates the synthesized adl_l1_netlist unchanged.
module adl_l1
  import adl_pkg::*;
#(
`ifdef ADL_SIG_BUILD
    parameter adl_cfg_t Cfg = AdlSigCfg
`else
    parameter adl_cfg_t Cfg = AdlBaseCfg
`endif
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    ld_req_valid_i,
    output logic                    ld_req_ready_o,
    input  adl_load_req_t           ld_req_i,
    output logic                    ld_rsp_valid_o,
    output adl_load_rsp_t           ld_rsp_o,
    input  logic                    st_req_valid_i,
    output logic                    st_req_ready_o,
    input  adl_store_req_t          st_req_i,
    input  logic                    ctrl_req_valid_i,
    output logic                    ctrl_req_ready_o,
    input  adl_ctrl_req_t           ctrl_req_i,
    output logic                    ctrl_rsp_valid_o,
    output adl_ctrl_rsp_t           ctrl_rsp_o,
    output logic                    abort_valid_o,
    input  logic                    abort_ready_i,
    output adl_abort_t              abort_o,
    input  logic                    irq_i,
    output logic                    link_ready_o,
    input  logic                    hn_link_ready_i,
    output logic                    req_valid_o,
    output adl_fab_req_t            req_o,
    input  logic                    req_credit_i,
    input  logic                    fill_valid_i,
    input  adl_fab_fill_t           fill_i,
    output logic                    fill_credit_o,
    input  logic                    ack_valid_i,
    input  adl_fab_ack_t            ack_i,
    output logic                    ack_credit_o,
    input  logic                    snp_valid_i,
    input  adl_fab_snp_t            snp_i,
    output logic                    snp_credit_o,
    output logic                    rsp_valid_o,
    output adl_fab_rsp_t            rsp_o,
    input  logic                    rsp_credit_i,
    output logic                    dat_valid_o,
    output adl_fab_dat_t            dat_o,
    input  logic                    dat_wb_credit_i,
    input  logic                    dat_snp_credit_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o
);

`ifdef ADL_SIG_BUILD
  localparam bit NetlistSig = 1'b1;
`else
  localparam bit NetlistSig = 1'b0;
`endif

  if (Cfg.SigEnable != NetlistSig) begin : gen_build_mismatch
    $error("the netlist was synthesized for the other build");
  end

  adl_l1_netlist u_netlist (.*);

endmodule
