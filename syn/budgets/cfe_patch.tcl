set port_times {
  apb_req_i                      2023
  apb_resp_o                     1326
  cam_addr_i                      884
  cam_result_o                   1913
  commit_boundary_i              2723
  commit_pending_o                502
  enc_match_o                     684
  gen_o                           609
  patch_swap_o                   1597
  pram_en_i                      2692
  pram_rdata_o                    876
  pram_row_i                     2677
  redirect_i                     1270
}
