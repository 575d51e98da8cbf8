set port_times {
  ckpt_rd_i                      2312
  ckpt_rd_idx_i                  1925
  ckpt_top_o                      481
  itt_fold_i                     1854
  itt_hit_o                       473
  itt_target_o                    505
  kill_i                         2572
  p0_en_i                        2173
  p0_go_i                        2716
  p0_pc_i                         747
  p1_go_i                        2683
  p2_blk_i                       2115
  p2_fire_i                      2282
  p2_idx_i                       1214
  ras_below_o                    1080
  ras_third_o                     828
  ras_top_o                      1253
  read_first_i                    549
  repair_i                       2347
  stall_o                         584
  sweep_addr_i                   1512
  sweep_i                         949
  train_busy_o                    719
  train_i                        1352
  train_rd_i                     2161
  train_rd_idx_i                 1425
}
