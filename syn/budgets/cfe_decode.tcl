set port_times {
  dec_group_o                     399
  dec_ready_i                    2191
  dec_valid_o                     475
  enc_match_i                     753
  fill_o                          399
  fill_valid_o                   2240
  flush_i                        1100
  gen_i                          1821
  idle_o                          961
  inst_group_i                   1791
  inst_ready_o                   1721
  inst_valid_i                    791
  start_o                        1977
  start_ready_i                  2645
  start_valid_o                  1587
}
