set port_times {
  flush_i                    2800
  itt_fold_o                  796
  p0_en_i                    2271
  p0_go_i                    2667
  p0_loop_exit_o             1835
  p0_loop_reach_i            2673
  p0_loop_slot_o             1598
  p0_pc_i                     483
  p0_req_i                    737
  p1_go_i                    2655
  p2_cond_loop_o             1230
  p2_cond_slot_i             1159
  p2_cond_taken_o            1422
  p2_cond_valid_i            1156
  p2_fire_i                  2328
  p2_idx_i                   2409
  p2_push_bits_i             2484
  p2_push_cnt_i              2306
  repair_i                   2799
  stall_o                    1172
  sweep_addr_i               1598
  sweep_i                     966
  train_i                    1615
  train_rd_i                 2662
  train_rd_idx_i             2618
}
