// Active patch CAM: the table in use and its lookup of the four bank addresses.
module cfe_patch_cam
  import cfe_pkg::*;
  import cfe_ucode_pkg::*;
#(
    parameter cfe_cfg_t    Cfg  = CfeDefaultCfg,
    parameter int unsigned CamN = Cfg.patch_cam_entries
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      swap_i,
    input  cfe_cam_entry_t  [   CamN-1:0]             staged_i,
    output cfe_cam_entry_t  [   CamN-1:0]             active_o,
    input  logic            [UcBanks-1:0][UaddrW-1:0] addr_i,
    output cfe_cam_result_t [UcBanks-1:0]             result_o
);

  // ACTIVE TABLE
  cfe_cam_entry_t [CamN-1:0] cam_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_q <= '0;
    end else if (swap_i) begin
      cam_q <= staged_i;
    end
  end

  assign active_o = cam_q;

  // LOOKUP
  // Lowest matching entry wins. The mapped word keeps the address's bank bits,
  // so a substitution never moves a word to another bank.
  always_comb begin
    for (int unsigned port = 0; port < UcBanks; port++) begin
      logic found;
      logic [PatchIdxW-1:UcBankW] masked;
      found          = 1'b0;
      masked         = '0;
      result_o[port] = '0;
      for (int unsigned entry = 0; entry < CamN; entry++) begin
        if (!found && cam_q[entry].valid &&
            ((addr_i[port] ^ cam_q[entry].addr) & ~cam_q[entry].mask) == '0) begin
          masked = (cam_q[entry].target[PatchIdxW-1:UcBankW] &
                    ~cam_q[entry].mask[PatchIdxW-1:UcBankW]) |
                   (addr_i[port][PatchIdxW-1:UcBankW] & cam_q[entry].mask[PatchIdxW-1:UcBankW]);
          found = 1'b1;
          result_o[port].hit = 1'b1;
          result_o[port].index = {masked, addr_i[port][UcBankW-1:0]};
          result_o[port].detour = cam_q[entry].detour && addr_i[port] == cam_q[entry].addr;
          result_o[port].length = cam_q[entry].length;
          result_o[port].ret = cam_q[entry].ret;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar port = 0; port < UcBanks; port++) begin : g_assert
    a_target_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o[port].hit |-> result_o[port].index[UcBankW-1:0] == addr_i[port][UcBankW-1:0]);
  end
`endif

endmodule
