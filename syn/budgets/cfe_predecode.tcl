set port_times {
  flush_i                    1090
  inst_group_o               1420
  inst_ready_i                963
  inst_valid_o               1321
  pd_keep_o                  1429
  pd_redirect_o               426
  slot_wb_o                   613
  win_i                      2762
  win_ready_o                2600
  win_valid_i                1574
}
