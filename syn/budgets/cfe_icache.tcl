set port_times {
  axi_req_o                   488
  axi_resp_i                 2598
  binv_o                     2077
  csr_i                      1011
  data_en_i                  2183
  events_o                   2360
  flush_i                     625
  ptw_req_o                   489
  ptw_resp_i                 2715
  redirect_i                 2468
  req_ready_o                1135
  win_o                       911
  win_ready_i                2600
  win_valid_o                1574
}
