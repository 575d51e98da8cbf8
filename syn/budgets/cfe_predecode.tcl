set port_times {
  enc_match_i                     769
  flush_i                        1189
  inst_group_o                   1776
  inst_ready_i                   1720
  inst_valid_o                    791
  pd_keep_o                      1295
  pd_redirect_o                   493
  pd_straddler_o                 1599
  slot_wb_o                       757
  streamed_i                     1487
  win_i                          1591
  win_ready_o                    2550
  win_valid_i                    1687
}
