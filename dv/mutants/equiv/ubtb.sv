// Micro-BTB at the small size with every input free.
module cfe_eqv_ubtb
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeSmallCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic          [  VaW-1:0] lookup_pc_i,
    input  logic          [  VaW-1:0] ras_top_i,
    input  logic                      lookup_go_i,
    output cfe_pred_blk_t             pred_o,
    output logic          [  VaW-1:0] next_pc_o,
    input  logic                      exit_i,
    input  logic          [SlotW-1:0] exit_slot_i,
    output logic                      exit_reach_o,
    input  logic                      update_i,
    input  logic                      update_fix_i,
    input  cfe_pred_blk_t             update_blk_i
);

  cfe_ubtb #(.Cfg(Cfg)) u_ubtb (.*);

endmodule
