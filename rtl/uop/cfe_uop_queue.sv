// Micro-op queue and delivery.
module cfe_uop_queue
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfe_redirect_t              redirect_i,
    input  cfe_flush_t                 flush_i,
    input  logic [Cfg.ftq_entries-1:0] p2_done_i,
    input  logic                       uc_valid_i,
    input  cfe_uop_group_t             uc_group_i,
    output logic                       uc_ready_o,
    input  logic                       dec_valid_i,
    input  cfe_uop_group_t             dec_group_i,
    output logic                       dec_ready_o,
    input  logic                       seq_valid_i,
    input  cfe_seq_group_t             seq_group_i,
    output logic                       seq_ready_o,
    input  logic                       seq_idle_i,
    input  logic                       dec_idle_i,
    input  logic                       commit_pending_i,
    output logic                       commit_boundary_o,
    output cfe_uop_group_t             uop_o,
    input  logic                       uop_ready_i,
    output cfe_deliver_t               deliver_o,
    output logic                       dec_clk_en_o,
    output logic                       ic_data_en_o,
    output logic [3:0]                 uops_out_o,
    output logic [3:0]                 insts_out_o,
    output cfe_queue_events_t          events_o
);
  assign uc_ready_o = 1'b0;
  assign dec_ready_o = 1'b0;
  assign seq_ready_o = 1'b0;
  assign commit_boundary_o = 1'b0;
  assign uop_o = '0;
  assign deliver_o = '0;
  assign dec_clk_en_o = 1'b1;
  assign ic_data_en_o = 1'b1;
  assign uops_out_o = '0;
  assign insts_out_o = '0;
  assign events_o = '0;
endmodule
