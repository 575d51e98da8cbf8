// Reduced-size build of the fetch unit for proofs and layout trials.
module cfe_ifu_small
  import cfe_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     test_en_i,
    input  logic           [VaW-1:0] boot_addr_i,
    input  cfe_csr_t                 csr_i,
    input  cfe_redirect_t            redirect_i,
    input  cfe_commit_t              commit_i,
    output cfe_uop_group_t           uop_o,
    input  logic                     uop_ready_i,
    output cfe_axi_req_t             axi_req_o,
    input  cfe_axi_resp_t            axi_resp_i,
    output cfe_ptw_req_t             ptw_req_o,
    input  cfe_ptw_resp_t            ptw_resp_i,
    input  cfe_apb_req_t             apb_req_i,
    output cfe_apb_resp_t            apb_resp_o,
    output cfe_events_t              events_o
);

  cfe_ifu_top #(
      .Cfg(CfeSmallCfg)
  ) u_ifu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .boot_addr_i(boot_addr_i),
      .csr_i      (csr_i),
      .redirect_i (redirect_i),
      .commit_i   (commit_i),
      .uop_o      (uop_o),
      .uop_ready_i(uop_ready_i),
      .axi_req_o  (axi_req_o),
      .axi_resp_i (axi_resp_i),
      .ptw_req_o  (ptw_req_o),
      .ptw_resp_i (ptw_resp_i),
      .apb_req_i  (apb_req_i),
      .apb_resp_o (apb_resp_o),
      .events_o   (events_o)
  );

endmodule
