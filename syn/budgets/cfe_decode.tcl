set port_times {
  dec_group_o                 419
  dec_ready_i                2284
  dec_valid_o                 499
  enc_match_i                1541
  fill_o                      419
  flush_i                     545
  gen_i                      2036
  idle_o                     1415
  inst_group_i               2703
  inst_ready_o                963
  inst_valid_i               1321
  start_o                    2165
  start_ready_i              2044
  start_valid_o              1516
}
