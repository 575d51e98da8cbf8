set port_times {
  ckpt_rd_i                      2295
  ckpt_rd_idx_i                  1945
  ckpt_top_o                      480
  itt_fold_i                     1914
  itt_hit_o                       474
  itt_target_o                    505
  kill_i                         2618
  p0_en_i                        2263
  p0_go_i                        2764
  p0_pc_i                         805
  p1_go_i                        2727
  p2_blk_i                       2162
  p2_fire_i                      2310
  p2_idx_i                       1224
  ras_below_o                    1134
  ras_third_o                     878
  ras_top_o                      1302
  repair_i                       2338
  stall_o                         581
  sweep_addr_i                   1575
  sweep_i                        1053
  train_i                        1400
  train_rd_i                     1916
  train_rd_idx_i                 1425
}
