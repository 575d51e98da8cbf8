set port_times {
  dec_group_o                     452
  dec_ready_i                    2275
  dec_valid_o                     541
  enc_match_i                     693
  fill_o                          452
  flush_i                         552
  gen_i                          1918
  inst_group_i                   1781
  inst_ready_o                    963
  start_o                        2110
  start_ready_i                  1960
  start_valid_o                  1520
  idle_o                         1415
  inst_valid_i                   1321
}
