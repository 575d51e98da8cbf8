set port_times {
  enc_match_i                     759
  flush_i                        1367
  inst_group_o                   1741
  inst_ready_i                   1646
  pd_keep_o                      1340
  pd_redirect_o                   495
  pd_straddler_o                 1596
  slot_wb_o                       764
  streamed_i                     1430
  win_i                          1622
  win_ready_o                    2557
  win_valid_i                    1656
  inst_valid_o                   1277
}
