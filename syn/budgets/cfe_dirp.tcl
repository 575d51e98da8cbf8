set port_times {
  flush_i                         504
  itt_fold_o                     1854
  p0_en_i                        2145
  p0_go_i                        2664
  p0_loop_exit_o                 1806
  p0_loop_reach_i                2616
  p0_loop_slot_o                 1537
  p0_pc_i                         491
  p1_go_i                        2660
  p2_cond_slot_i                 1959
  p2_fire_i                      2305
  p2_idx_i                       2181
  p2_push_bits_i                 2409
  p2_push_cnt_i                  2290
  p2_slot_loop_o                 2010
  p2_slot_taken_o                 952
  read_first_i                    536
  repair_i                       2641
  stall_o                         717
  sweep_addr_i                   1437
  sweep_i                         953
  train_busy_o                    881
  train_i                        1141
  train_rd_i                     2652
  train_rd_idx_i                 2458
}
