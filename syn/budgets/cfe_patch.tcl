set port_times {
  apb_req_i                      1994
  apb_resp_o                     1315
  cam_addr_i                      932
  cam_result_o                   2007
  commit_boundary_i              2708
  commit_pending_o                472
  enc_match_o                     743
  gen_o                           611
  patch_swap_o                   1505
  pram_en_i                      2598
  pram_rdata_o                    878
  redirect_i                     1167
}
