set port_times {
  commit_boundary_o          2663
  commit_pending_i            503
  dec_clk_en_o               1487
  dec_group_i                1251
  dec_idle_i                 1415
  dec_ready_o                2284
  dec_valid_i                 499
  deliver_o                  2632
  events_o                    467
  flush_i                     600
  ic_data_en_o               1032
  insts_out_o                 467
  p2_done_i                  1116
  redirect_i                 2593
  seq_group_i                2320
  seq_idle_i                  830
  seq_ready_o                1851
  seq_valid_i                1206
  stream_o                    354
  uop_o                       483
  uop_ready_i                1889
  uops_out_o                  467
}
