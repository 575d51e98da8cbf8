set port_times {
  flush_i                        1100
  inst_group_o                   1772
  inst_ready_i                   1665
  pd_keep_o                      1261
  pd_redirect_o                   510
  pd_straddler_o                 1564
  slot_wb_o                       757
  win_i                          1607
  win_ready_o                    2564
  win_valid_i                    1630
  inst_valid_o                   1320
}
