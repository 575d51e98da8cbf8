// Pre-decode and alignment.
module cfe_predecode
  import cfe_pkg::*;
#(
    parameter cfe_cfg_t Cfg = CfeDefaultCfg
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  cfe_flush_t        flush_i,
    input  logic              win_valid_i,
    input  cfe_fetch_window_t win_i,
    output logic              win_ready_o,
    output logic              inst_valid_o,
    output cfe_inst_group_t   inst_group_o,
    input  logic              inst_ready_i,
    output cfe_pd_redirect_t  pd_redirect_o,
    output cfe_slot_wb_t      slot_wb_o
);
  assign win_ready_o = 1'b0;
  assign inst_valid_o = 1'b0;
  assign inst_group_o = '0;
  assign pd_redirect_o = '0;
  assign slot_wb_o = '0;
endmodule
