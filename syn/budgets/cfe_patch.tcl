set port_times {
  apb_req_i                      1994
  apb_resp_o                     1315
  cam_addr_i                      937
  cam_result_o                   2003
  commit_boundary_i              2711
  commit_pending_o                491
  enc_match_o                     753
  gen_o                           610
  patch_swap_o                   1488
  pram_en_i                      2604
  pram_rdata_o                    878
  redirect_i                     1164
}
