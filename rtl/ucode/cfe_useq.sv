// Microcode sequencer.
module cfe_useq
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  cfe_redirect_t   redirect_i,
    input  cfe_flush_t      flush_i,
    input  logic            dec_start_valid_i,
    input  cfe_seq_start_t  dec_start_i,
    output logic            dec_start_ready_o,
    input  logic            uc_start_valid_i,
    input  cfe_seq_start_t  uc_start_i,
    output logic            uc_start_ready_o,
    output logic            seq_valid_o,
    output cfe_seq_group_t  seq_group_o,
    input  logic            seq_ready_i,
    output logic            idle_o,
    input  logic [GenW-1:0] gen_i,
    input  logic            commit_pending_i,
    output cfe_seq_events_t events_o
);
  assign dec_start_ready_o = 1'b0;
  assign uc_start_ready_o = 1'b0;
  assign seq_valid_o = 1'b0;
  assign seq_group_o = '0;
  assign idle_o = 1'b1;
  assign events_o = '0;
endmodule
