set port_times {
  flush_i                         499
  itt_fold_o                     1863
  p0_en_i                        2165
  p0_go_i                        2656
  p0_loop_exit_o                 1864
  p0_loop_reach_i                2638
  p0_loop_slot_o                 1638
  p0_pc_i                         476
  p1_go_i                        2650
  p2_cond_slot_i                 1979
  p2_fire_i                      2308
  p2_idx_i                       2183
  p2_push_bits_i                 2434
  p2_push_cnt_i                  2309
  p2_slot_loop_o                  915
  p2_slot_taken_o                1036
  read_first_i                    534
  repair_i                       2652
  stall_o                         710
  sweep_addr_i                   1437
  sweep_i                         880
  train_busy_o                    876
  train_i                        1175
  train_rd_i                     2666
  train_rd_idx_i                 2458
}
