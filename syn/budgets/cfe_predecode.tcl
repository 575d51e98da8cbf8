set port_times {
  enc_match_i                     779
  flush_i                        1218
  inst_group_o                   1791
  inst_ready_i                   1721
  inst_valid_o                    791
  pd_keep_o                      1167
  pd_redirect_o                   491
  pd_straddler_o                 1597
  slot_wb_o                       762
  streamed_i                     1495
  win_i                          1574
  win_ready_o                    2396
  win_valid_i                    1694
}
