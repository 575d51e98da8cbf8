set port_times {
  flush_i                        2790
  itt_fold_o                     1346
  p0_en_i                        2266
  p0_go_i                        2667
  p0_loop_exit_o                 1826
  p0_loop_reach_i                2632
  p0_loop_slot_o                 1605
  p0_pc_i                         473
  p0_req_i                        760
  p1_go_i                        2655
  p2_cond_loop_o                 1265
  p2_cond_slot_i                  980
  p2_cond_taken_o                1450
  p2_cond_valid_i                1058
  p2_fire_i                      2329
  p2_idx_i                       2186
  p2_push_bits_i                 2451
  p2_push_cnt_i                  2298
  repair_i                       2641
  stall_o                        1180
  sweep_addr_i                   1414
  sweep_i                        1036
  train_i                        1157
  train_rd_i                     2531
  train_rd_idx_i                 2462
}
