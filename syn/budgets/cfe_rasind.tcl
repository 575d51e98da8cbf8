set port_times {
  ckpt_rd_i                      1738
  ckpt_rd_idx_i                  1440
  ckpt_top_o                      481
  itt_fold_i                     1351
  itt_hit_o                       475
  itt_target_o                    508
  kill_i                         2628
  p0_en_i                        2279
  p0_go_i                        2782
  p0_pc_i                         495
  p0_req_i                        747
  p1_go_i                        2748
  p2_blk_i                       2170
  p2_fire_i                      2352
  p2_idx_i                       1254
  ras_below_o                    1159
  ras_third_o                     869
  ras_top_o                      1300
  repair_i                       2347
  stall_o                        1076
  sweep_addr_i                   1575
  sweep_i                        1052
  train_i                        1402
  train_rd_i                     1916
  train_rd_idx_i                 1425
}
