set port_times {
  dec_group_o                     418
  dec_ready_i                    2184
  dec_valid_o                     506
  enc_match_i                     684
  fill_o                          418
  fill_valid_o                   2250
  flush_i                        1080
  gen_i                          1821
  inst_group_i                   1772
  inst_ready_o                   1665
  start_o                        2141
  start_ready_i                  2585
  start_valid_o                  1474
  idle_o                         1392
  inst_valid_i                   1320
}
