set port_times {
  apb_req_i                      1994
  apb_resp_o                     1315
  cam_addr_i                      850
  cam_result_o                   2002
  commit_boundary_i              2720
  commit_pending_o                498
  enc_match_o                     684
  gen_o                           610
  patch_swap_o                   1532
  pram_en_i                      2589
  pram_rdata_o                    909
  redirect_i                     1197
}
