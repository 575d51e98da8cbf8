set port_times {
  ckpt_rd_i                  1749
  ckpt_rd_idx_i              1906
  ckpt_top_o                  964
  itt_fold_i                 2406
  itt_hit_o                   445
  itt_target_o                468
  p0_en_i                    2330
  p0_go_i                    2715
  p0_pc_i                    1824
  p0_req_i                    774
  p1_go_i                    2692
  p2_blk_i                   2510
  p2_fire_i                  2335
  p2_idx_i                   1261
  ras_below_o                1865
  ras_top_o                  1078
  repair_i                   2783
  stall_o                    1091
  sweep_addr_i               1579
  sweep_i                    1049
  train_i                    1830
  train_rd_i                 1936
  train_rd_idx_i             1684
}
