set port_times {
  flush_i                         472
  itt_fold_o                     1914
  p0_en_i                        2274
  p0_go_i                        2727
  p0_loop_exit_o                 1874
  p0_loop_reach_i                2631
  p0_loop_slot_o                 1633
  p0_pc_i                         492
  p1_go_i                        2727
  p2_cond_slot_i                 1992
  p2_fire_i                      2370
  p2_idx_i                       2182
  p2_push_bits_i                 2464
  p2_push_cnt_i                  2315
  p2_slot_loop_o                  896
  p2_slot_taken_o                 984
  repair_i                       2670
  stall_o                         736
  sweep_addr_i                   1413
  sweep_i                         946
  train_i                        1139
  train_rd_i                     2533
  train_rd_idx_i                 2458
}
