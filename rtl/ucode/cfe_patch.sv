// Microcode patch unit.
module cfe_patch
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg        = CfeDefaultCfg,
    parameter type      apb_req_t  = cfe_apb_req_t,
    parameter type      apb_resp_t = cfe_apb_resp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  cfe_redirect_t                  redirect_i,
    input  apb_req_t                       apb_req_i,
    output apb_resp_t                      apb_resp_o,
    output cfe_enc_match_t [EncMatchN-1:0] enc_match_o,
    output logic [GenW-1:0]                gen_o,
    output logic                           commit_pending_o,
    input  logic                           commit_boundary_i,
    output logic                           patch_swap_o
);
  assign apb_resp_o = '0;
  assign enc_match_o = '0;
  assign gen_o = '0;
  assign commit_pending_o = 1'b0;
  assign patch_swap_o = 1'b0;
endmodule
