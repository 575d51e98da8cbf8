// Six-wide decoders.
module cfe_decode
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  cfe_flush_t                     flush_i,
    input  logic                           inst_valid_i,
    input  cfe_inst_group_t                inst_group_i,
    output logic                           inst_ready_o,
    input  cfe_enc_match_t [EncMatchN-1:0] enc_match_i,
    input  logic [GenW-1:0]                gen_i,
    output logic                           dec_valid_o,
    output cfe_uop_group_t                 dec_group_o,
    input  logic                           dec_ready_i,
    output logic                           start_valid_o,
    output cfe_seq_start_t                 start_o,
    input  logic                           start_ready_i,
    output logic                           fill_valid_o,
    output cfe_uc_fill_t                   fill_o,
    output logic                           idle_o
);
  assign inst_ready_o = 1'b0;
  assign dec_valid_o = 1'b0;
  assign dec_group_o = '0;
  assign start_valid_o = 1'b0;
  assign start_o = '0;
  assign fill_valid_o = 1'b0;
  assign fill_o = '0;
  assign idle_o = 1'b1;
endmodule
