set port_times {
  ckpt_rd_i                      1738
  ckpt_rd_idx_i                  1440
  ckpt_top_o                      481
  itt_fold_i                     1914
  itt_hit_o                       475
  itt_target_o                    507
  kill_i                         2631
  p0_en_i                        2279
  p0_go_i                        2785
  p0_pc_i                         804
  p1_go_i                        2748
  p2_blk_i                       2157
  p2_fire_i                      2352
  p2_idx_i                       1214
  ras_below_o                    1157
  ras_third_o                     895
  ras_top_o                      1306
  repair_i                       2347
  stall_o                         589
  sweep_addr_i                   1575
  sweep_i                        1053
  train_i                        1414
  train_rd_i                     1916
  train_rd_idx_i                 1425
}
