// Micro-BTB at the default size with every input free.
module cfe_eqv_ubtb
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
(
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

  cfe_ubtb #(
      .Cfg(CfeDefaultCfg)
  ) u_ubtb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lookup_pc_i (lookup_pc_i),
      .ras_top_i   (ras_top_i),
      .lookup_go_i (lookup_go_i),
      .pred_o      (pred_o),
      .next_pc_o   (next_pc_o),
      .exit_i      (exit_i),
      .exit_slot_i (exit_slot_i),
      .exit_reach_o(exit_reach_o),
      .update_i    (update_i),
      .update_fix_i(update_fix_i),
      .update_blk_i(update_blk_i)
  );

endmodule
