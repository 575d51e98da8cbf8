set port_times {
  dec_group_o                     457
  dec_ready_i                    2167
  dec_valid_o                     537
  enc_match_i                     684
  fill_o                          457
  fill_valid_o                   2268
  flush_i                         898
  gen_i                          1820
  inst_group_i                   1784
  inst_ready_o                   1447
  start_o                        2127
  start_ready_i                  2587
  start_valid_o                  1479
  idle_o                         1414
  inst_valid_i                   1324
}
