// Return stack and indirect table driven by the next-fetch predictor's P0 and P1 handshake.
module cfe_eqv_rasind_env
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t    Cfg    = CfeSmallCfg,
    parameter int unsigned SweepW = $clog2(Cfg.sweep_cycles)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       adv_i,
    input  logic                                       kill_i,
    input  logic                                       restart_valid_i,
    input  logic          [     VaW-1:0]               restart_pc_i,
    input  logic                                       override_i,
    input  logic          [ FtqIdxW-1:0]               wptr_i,
    input  logic                                       sweep_i,
    input  logic          [  SweepW-1:0]               sweep_addr_i,
    input  logic                                       read_first_i,
    input  logic                                       p0_loop_exit_i,
    input  logic          [   SlotW-1:0]               p0_loop_slot_i,
    input  logic          [ PushMax-1:0][WinSlots-1:0] p2_slot_taken_i,
    input  logic          [WinSlots-1:0]               p2_slot_loop_i,
    input  logic          [     VaW-1:0]               ras_top_i,
    input  logic          [     VaW-1:0]               ras_below_i,
    input  logic          [     VaW-1:0]               ras_third_i,
    input  logic                                       itt_hit_i,
    input  logic          [     VaW-1:0]               p0_pc_i,
    input  logic          [     VaW-1:0]               itt_target_i,
    input  logic                                       train_rd_i,
    input  logic          [ FtqIdxW-1:0]               train_rd_idx_i,
    input  cfe_train_t                                 train_i,
    input  cfe_fold_t                                  itt_fold_i,
    input  logic                                       p2_fire_i,
    input  logic          [ FtqIdxW-1:0]               p2_idx_i,
    input  cfe_pred_blk_t                              p2_blk_i,
    input  cfe_repair_t                                repair_i,
    input  logic                                       ckpt_rd_i,
    input  logic          [ FtqIdxW-1:0]               ckpt_rd_idx_i,
    output logic                                       stall_o,
    output logic                                       train_busy_o,
    output logic          [     VaW-1:0]               ras_top_o,
    output logic          [     VaW-1:0]               ras_below_o,
    output logic          [     VaW-1:0]               ras_third_o,
    output logic                                       itt_hit_o,
    output logic          [     VaW-1:0]               itt_target_o,
    output logic          [     VaW-1:0]               ckpt_top_o
);

  // P0 AND P1 FROM THE PREDICTOR
  // The P0 address is a free input, so the proof holds for any address.
  logic p0_go;
  logic p1_go;
  logic p0_req;
  logic p0_en;

  // verilator lint_off PINCONNECTEMPTY
  cfe_nfp #(
      .Cfg(Cfg)
  ) u_nfp (
      .*,
      .stall_o(),
      .train_busy_o(),
      .p1_valid_o(),
      .p1_blk_o(),
      .p2_valid_o(),
      .p2_idx_o(),
      .p2_blk_o(),
      .p2_override_o(),
      .p2_fire_o(),
      .p0_go_o(p0_go),
      .p1_go_o(p1_go),
      .p0_pc_o(),
      .p0_req_o(p0_req),
      .p0_en_o(p0_en),
      .p0_loop_reach_o(),
      .p2_cond_slot_o(),
      .p2_push_cnt_o(),
      .p2_push_bits_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // UNIT UNDER PROOF
  cfe_rasind #(
      .Cfg(Cfg)
  ) u_rasind (
      .*,
      .p0_req_i(p0_req),
      .p0_en_i (p0_en),
      .p0_go_i (p0_go),
      .p1_go_i (p1_go)
  );

endmodule
