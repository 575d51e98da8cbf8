set port_times {
  dec_group_o                     399
  dec_ready_i                    2118
  dec_valid_o                     496
  enc_match_i                     743
  fill_o                          399
  fill_valid_o                   2169
  flush_i                        1058
  gen_i                          1946
  inst_group_i                   1741
  inst_ready_o                   1646
  start_o                        1997
  start_ready_i                  2632
  start_valid_o                  1523
  idle_o                         1392
  inst_valid_i                   1277
}
