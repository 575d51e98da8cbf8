set port_times {
  flush_i                         475
  itt_fold_o                     1917
  p0_en_i                        2195
  p0_go_i                        2704
  p0_loop_exit_o                 1909
  p0_loop_reach_i                2604
  p0_loop_slot_o                 1632
  p0_pc_i                         508
  p1_go_i                        2719
  p2_cond_slot_i                 1991
  p2_fire_i                      2325
  p2_idx_i                       2185
  p2_push_bits_i                 2434
  p2_push_cnt_i                  2321
  p2_slot_loop_o                  923
  p2_slot_taken_o                1025
  repair_i                       2684
  stall_o                         710
  sweep_addr_i                   1414
  sweep_i                         982
  train_i                        1205
  train_rd_i                     2533
  train_rd_idx_i                 2458
}
