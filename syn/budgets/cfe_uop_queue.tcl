set port_times {
  commit_boundary_o              2612
  commit_pending_i                545
  dec_group_i                     452
  dec_ready_o                    2275
  dec_valid_i                     541
  deliver_o                      2639
  events_o                        528
  flush_i                         615
  ic_data_en_o                   1035
  insts_out_o                     528
  p2_done_i                      1095
  redirect_i                     1178
  seq_group_i                    1390
  seq_idle_i                      851
  seq_ready_o                    1849
  seq_valid_i                    1214
  stream_o                        360
  uop_o                           611
  uop_ready_i                    1881
  uops_out_o                      528
  dec_clk_en_o                   1487
  dec_idle_i                     1415
}
