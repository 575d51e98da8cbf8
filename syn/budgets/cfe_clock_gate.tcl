set port_times {
  test_en_i                      1280
  clk_o                          5332
  en_i                           1471
}
