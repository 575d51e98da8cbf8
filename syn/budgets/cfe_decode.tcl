set port_times {
  dec_group_o                     396
  dec_ready_i                    2195
  dec_valid_o                     504
  enc_match_i                     755
  fill_o                          396
  fill_valid_o                   2276
  flush_i                        1015
  gen_i                          1821
  inst_group_i                   1761
  inst_ready_o                   1741
  start_o                        2018
  start_ready_i                  2634
  start_valid_o                  1542
  idle_o                         1418
  inst_valid_i                   1307
}
