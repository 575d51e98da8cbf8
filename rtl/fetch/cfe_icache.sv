// Instruction cache with AXI4 read master and ITLB.
module cfe_icache
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg        = CfeDefaultCfg,
    parameter type      axi_req_t  = cfe_axi_req_t,
    parameter type      axi_resp_t = cfe_axi_resp_t,
    parameter type      ptw_req_t  = cfe_ptw_req_t,
    parameter type      ptw_resp_t = cfe_ptw_resp_t
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  cfe_csr_t          csr_i,
    input  cfe_redirect_t     redirect_i,
    input  cfe_flush_t        flush_i,
    input  logic              req_valid_i,
    input  cfe_fetch_block_t  req_blk_i,
    input  logic              req_extra_i,
    output logic              req_ready_o,
    input  logic              data_en_i,
    input  logic [EpochW-1:0] epoch_i,
    output logic              win_valid_o,
    output cfe_fetch_window_t win_o,
    input  logic              win_ready_i,
    output cfe_binv_t         binv_o,
    output axi_req_t          axi_req_o,
    input  axi_resp_t         axi_resp_i,
    output ptw_req_t          ptw_req_o,
    input  ptw_resp_t         ptw_resp_i,
    output cfe_ic_events_t    events_o
);
  assign req_ready_o = 1'b0;
  assign win_valid_o = 1'b0;
  assign win_o = '0;
  assign binv_o = '0;
  assign axi_req_o = '0;
  assign ptw_req_o = '0;
  assign events_o = '0;
endmodule
