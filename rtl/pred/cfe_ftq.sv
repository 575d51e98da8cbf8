// Fetch target queue.
module cfe_ftq
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [VaW-1:0]             boot_addr_i,
    input  cfe_redirect_t              redirect_i,
    input  cfe_commit_t                commit_i,
    input  cfe_pd_redirect_t           pd_redirect_i,
    input  cfe_pd_redirect_t           uc_redirect_i,
    input  cfe_slot_wb_t               slot_wb_i,
    input  logic                       patch_restart_i,
    input  cfe_deliver_t               deliver_i,
    output logic                       fetch_valid_o,
    output cfe_fetch_block_t           fetch_blk_o,
    input  logic                       fetch_ready_i,
    output cfe_flush_t                 flush_o,
    output logic [Cfg.ftq_entries-1:0] p2_done_o,
    output cfe_pred_events_t           events_o
);
  assign fetch_valid_o = 1'b0;
  assign fetch_blk_o = '0;
  assign flush_o = '0;
  assign p2_done_o = '0;
  assign events_o = '0;
endmodule
