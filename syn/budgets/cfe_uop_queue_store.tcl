set port_times {
  rd_bank_i                               414
  rd_idx_i                               1184
  rd_uop_o                                798
  read_i                                 2535
  wr_idx_i                               1211
  wr_lane_i                              1014
  wr_mask_i                              2239
  wr_uop_i                               2466
  write_i                                2444
}
