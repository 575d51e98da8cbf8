set port_times {
  ckpt_rd_i                      1725
  ckpt_rd_idx_i                  1475
  ckpt_top_o                     1110
  itt_fold_i                     1387
  itt_hit_o                       481
  itt_target_o                    510
  p0_en_i                        2323
  p0_go_i                        2714
  p0_pc_i                         507
  p0_req_i                        800
  p1_go_i                        2692
  p2_blk_i                       2354
  p2_fire_i                      2336
  p2_idx_i                       1194
  ras_below_o                    1843
  ras_top_o                      1089
  repair_i                       2341
  stall_o                        1103
  sweep_addr_i                   1515
  sweep_i                        1117
  train_i                        1690
  train_rd_i                     1908
  train_rd_idx_i                 1427
}
