set port_times {
  cam_addr_o                      884
  cam_result_i                   1913
  commit_pending_i               1016
  dec_start_i                    2127
  dec_start_ready_o              2587
  dec_start_valid_i              1479
  events_o                       2831
  flush_i                         993
  idle_o                          777
  pram_en_o                      2692
  pram_rdata_i                    876
  pram_row_o                     2677
  redirect_i                     1865
  seq_group_o                    1343
  seq_ready_i                    2015
  seq_valid_o                    1128
  uc_start_i                     2405
  uc_start_ready_o                821
  uc_start_valid_i               2190
}
