set port_times {
  flush_i                        1189
  inst_group_o                   1781
  inst_ready_i                    958
  pd_keep_o                      1474
  pd_redirect_o                   506
  slot_wb_o                       759
  win_i                          1619
  win_ready_o                    2568
  win_valid_i                    1572
  inst_valid_o                   1316
}
