set port_times {
  axi_req_o                       554
  axi_resp_i                     1882
  binv_o                         1641
  csr_i                           649
  data_en_i                      2145
  events_o                       2572
  flush_i                         692
  ptw_req_o                       572
  ptw_resp_i                     1756
  redirect_i                     1271
  req_blk_i                      1282
  req_extra_i                    2465
  req_ready_o                     984
  req_valid_i                    2423
  win_o                          1619
  win_ready_i                    2568
  win_valid_o                    1572
}
