// Next-fetch predictor at the small size with every input free.
module cfe_eqv_nfp
  import cfe_pkg::*;
  import cfe_pred_pkg::*;
#(
    parameter cfe_cfg_t    Cfg    = CfeSmallCfg,
    parameter int unsigned SweepW = $clog2(Cfg.sweep_cycles)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   adv_i,
    input  logic                                   kill_i,
    input  logic                                   restart_valid_i,
    input  logic          [    VaW-1:0]            restart_pc_i,
    input  logic                                   override_i,
    input  logic          [FtqIdxW-1:0]            wptr_i,
    input  logic                                   sweep_i,
    input  logic          [ SweepW-1:0]            sweep_addr_i,
    output logic                                   stall_o,
    output logic                                   p1_valid_o,
    output cfe_pred_blk_t                          p1_blk_o,
    output logic                                   p2_valid_o,
    output logic          [FtqIdxW-1:0]            p2_idx_o,
    output cfe_pred_blk_t                          p2_blk_o,
    output logic                                   p2_override_o,
    output logic                                   p2_fire_o,
    output logic                                   p0_go_o,
    output logic                                   p1_go_o,
    output logic          [    VaW-1:0]            p0_pc_o,
    output logic                                   p0_req_o,
    output logic                                   p0_en_o,
    input  logic                                   p0_loop_exit_i,
    input  logic          [  SlotW-1:0]            p0_loop_slot_i,
    output logic                                   p0_loop_reach_o,
    output logic          [PushMax-1:0]            p2_cond_valid_o,
    output logic          [PushMax-1:0][SlotW-1:0] p2_cond_slot_o,
    input  logic          [PushMax-1:0]            p2_cond_taken_i,
    input  logic          [PushMax-1:0]            p2_cond_loop_i,
    output logic          [        1:0]            p2_push_cnt_o,
    output logic          [PushMax-1:0]            p2_push_bits_o,
    input  logic          [    VaW-1:0]            ras_top_i,
    input  logic                                   itt_hit_i,
    input  logic          [    VaW-1:0]            itt_target_i,
    input  logic                                   train_rd_i,
    input  logic          [FtqIdxW-1:0]            train_rd_idx_i,
    input  cfe_train_t                             train_i
);

  cfe_nfp #(.Cfg(Cfg)) u_nfp (.*);

endmodule
