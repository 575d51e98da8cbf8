set port_times {
  flush_i                         466
  itt_fold_o                     1914
  p0_en_i                        2253
  p0_go_i                        2706
  p0_loop_exit_o                 1835
  p0_loop_reach_i                2632
  p0_loop_slot_o                 1571
  p0_pc_i                         486
  p1_go_i                        2705
  p2_cond_slot_i                 2001
  p2_fire_i                      2339
  p2_idx_i                       2189
  p2_push_bits_i                 2471
  p2_push_cnt_i                  2316
  p2_slot_loop_o                  917
  p2_slot_taken_o                1005
  repair_i                       2671
  stall_o                         725
  sweep_addr_i                   1413
  sweep_i                         946
  train_i                        1138
  train_rd_i                     2533
  train_rd_idx_i                 2458
}
