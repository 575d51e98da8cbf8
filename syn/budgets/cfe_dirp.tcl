set port_times {
  flush_i                        2819
  itt_fold_o                     1373
  p0_en_i                        2231
  p0_go_i                        2685
  p0_loop_exit_o                 1713
  p0_loop_reach_i                2641
  p0_loop_slot_o                 1479
  p0_pc_i                         471
  p0_req_i                        748
  p1_go_i                        2679
  p2_cond_slot_i                 1983
  p2_fire_i                      2356
  p2_idx_i                       2183
  p2_push_bits_i                 2431
  p2_push_cnt_i                  2306
  p2_slot_loop_o                 2053
  p2_slot_taken_o                1020
  repair_i                       2652
  stall_o                         811
  sweep_addr_i                   1414
  sweep_i                         963
  train_i                        1133
  train_rd_i                     2533
  train_rd_idx_i                 2458
}
