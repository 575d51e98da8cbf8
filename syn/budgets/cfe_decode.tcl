set port_times {
  dec_group_o                     432
  dec_ready_i                    2260
  dec_valid_o                     500
  enc_match_i                     693
  fill_o                          432
  fill_valid_o                   2328
  flush_i                         575
  gen_i                          1918
  inst_group_i                   1781
  inst_ready_o                    958
  start_o                        2110
  start_ready_i                  2619
  start_valid_o                  1530
  idle_o                         1428
  inst_valid_i                   1316
}
