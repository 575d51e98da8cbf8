// Micro-op cache.
module cfe_uop_cache
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  cfe_csr_t          csr_i,
    input  cfe_redirect_t     redirect_i,
    input  cfe_flush_t        flush_i,
    input  logic              patch_swap_i,
    input  logic              fetch_valid_i,
    input  cfe_fetch_block_t  fetch_blk_i,
    output logic              fetch_ready_o,
    output logic              ic_req_valid_o,
    output cfe_fetch_block_t  ic_req_blk_o,
    output logic              ic_req_extra_o,
    input  logic              ic_req_ready_i,
    input  cfe_binv_t         binv_i,
    input  logic              fill_valid_i,
    input  cfe_uc_fill_t      fill_i,
    output logic [EpochW-1:0] epoch_o,
    output logic              uc_valid_o,
    output cfe_uop_group_t    uc_group_o,
    input  logic              uc_ready_i,
    output logic              start_valid_o,
    output cfe_seq_start_t    start_o,
    input  logic              start_ready_i,
    output cfe_pd_redirect_t  uc_redirect_o,
    output cfe_uc_events_t    events_o
);
  assign fetch_ready_o = 1'b0;
  assign ic_req_valid_o = 1'b0;
  assign ic_req_blk_o = '0;
  assign ic_req_extra_o = 1'b0;
  assign epoch_o = '0;
  assign uc_valid_o = 1'b0;
  assign uc_group_o = '0;
  assign start_valid_o = 1'b0;
  assign start_o = '0;
  assign uc_redirect_o = '0;
  assign events_o = '0;
endmodule
