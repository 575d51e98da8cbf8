set port_times {
  ckpt_rd_i                      2323
  ckpt_rd_idx_i                  1966
  ckpt_top_o                      499
  itt_fold_i                     1863
  itt_hit_o                       490
  itt_target_o                    525
  kill_i                         2582
  p0_en_i                        2188
  p0_go_i                        2706
  p0_pc_i                         747
  p1_go_i                        2673
  p2_blk_i                       2146
  p2_fire_i                      2285
  p2_idx_i                       1217
  ras_below_o                    1080
  ras_third_o                     828
  ras_top_o                      1302
  read_first_i                    547
  repair_i                       2274
  stall_o                         582
  sweep_addr_i                   1512
  sweep_i                         912
  train_busy_o                    720
  train_i                        1367
  train_rd_i                     2193
  train_rd_idx_i                 1425
}
