set port_times {
  axi_req_o                       554
  axi_resp_i                     1882
  binv_o                         2333
  csr_i                           632
  data_en_i                      2138
  events_o                       2504
  flush_i                         664
  ptw_req_o                       572
  ptw_resp_i                     1756
  redirect_i                     1511
  req_ready_o                    1188
  win_o                          1619
  win_ready_i                    2568
  win_valid_o                    1573
}
