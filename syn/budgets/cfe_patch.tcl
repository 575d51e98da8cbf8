set port_times {
  apb_req_i                  2729
  apb_resp_o                  475
  cam_addr_i                  910
  cam_result_o               1751
  commit_boundary_i          2784
  commit_pending_o            503
  enc_match_o                 559
  gen_o                       630
  patch_swap_o               1660
  pram_en_i                  2733
  pram_rdata_o                832
  pram_row_i                 2706
  redirect_i                 1327
}
