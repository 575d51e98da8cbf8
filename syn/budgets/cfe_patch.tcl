set port_times {
  apb_req_i                      2023
  apb_resp_o                     1326
  cam_addr_i                      947
  cam_result_o                   1959
  commit_boundary_i              2720
  commit_pending_o                491
  enc_match_o                     684
  gen_o                           610
  patch_swap_o                   1529
  pram_en_i                      2702
  pram_rdata_o                    848
  pram_row_i                     2692
  redirect_i                     1201
}
