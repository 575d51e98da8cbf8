set port_times {
  cam_addr_o                      884
  cam_result_i                   1913
  commit_pending_i               1016
  dec_start_i                    2110
  dec_start_ready_o              1960
  dec_start_valid_i              1520
  events_o                       2831
  flush_i                         997
  idle_o                          851
  pram_en_o                      2692
  pram_rdata_i                    876
  pram_row_o                     2677
  redirect_i                     1865
  seq_group_o                    1359
  seq_ready_i                    2083
  seq_valid_o                    1214
  uc_start_ready_o                803
}
