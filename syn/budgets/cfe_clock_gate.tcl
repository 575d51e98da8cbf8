set port_times {
  test_en_i                      1280
  clk_o                          5314
  en_i                           1463
}
