set port_times {
  dec_group_o                     397
  dec_ready_i                    2124
  dec_valid_o                     496
  enc_match_i                     753
  fill_o                          397
  fill_valid_o                   2217
  flush_i                        1092
  gen_i                          1821
  idle_o                          961
  inst_group_i                   1776
  inst_ready_o                   1720
  inst_valid_i                    791
  start_o                        1977
  start_ready_i                  2645
  start_valid_o                  1573
}
