set port_times {
  cam_addr_o                  464
  cam_result_i               2459
  commit_pending_i            915
  dec_start_i                2337
  dec_start_ready_o          2044
  dec_start_valid_i          1516
  events_o                   2849
  flush_i                     952
  idle_o                      830
  pram_en_o                  2703
  pram_rdata_i               1930
  pram_row_o                 2667
  redirect_i                 2713
  seq_group_o                 425
  seq_ready_i                2090
  seq_valid_o                1206
  uc_start_ready_o            660
}
