set port_times {
  ckpt_rd_i                      1746
  ckpt_rd_idx_i                  1413
  ckpt_top_o                      491
  itt_fold_i                     1373
  itt_hit_o                       485
  itt_target_o                    518
  kill_i                         2628
  p0_en_i                        2269
  p0_go_i                        2722
  p0_pc_i                         501
  p0_req_i                        749
  p1_go_i                        2702
  p2_blk_i                       2152
  p2_fire_i                      2338
  p2_idx_i                       1254
  ras_below_o                    1131
  ras_third_o                     836
  ras_top_o                      1321
  repair_i                       2278
  stall_o                        1078
  sweep_addr_i                   1575
  sweep_i                        1052
  train_i                        1407
  train_rd_i                     1916
  train_rd_idx_i                 1425
}
