set port_times {
  ckpt_rd_i                      2348
  ckpt_rd_idx_i                  1996
  ckpt_top_o                      485
  itt_fold_i                     1917
  itt_hit_o                       479
  itt_target_o                    512
  kill_i                         2609
  p0_en_i                        2268
  p0_go_i                        2763
  p0_pc_i                         813
  p1_go_i                        2741
  p2_blk_i                       2165
  p2_fire_i                      2296
  p2_idx_i                       1219
  ras_below_o                    1149
  ras_third_o                     886
  ras_top_o                      1315
  repair_i                       2351
  stall_o                         578
  sweep_addr_i                   1575
  sweep_i                        1060
  train_i                        1453
  train_rd_i                     1916
  train_rd_idx_i                 1425
}
