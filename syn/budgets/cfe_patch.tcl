set port_times {
  apb_req_i                      1994
  apb_resp_o                     1315
  cam_addr_i                      850
  cam_result_o                   2002
  commit_boundary_i              2712
  commit_pending_o                491
  enc_match_o                     755
  gen_o                           610
  patch_swap_o                   1498
  pram_en_i                      2582
  pram_rdata_o                    909
  redirect_i                     1165
}
