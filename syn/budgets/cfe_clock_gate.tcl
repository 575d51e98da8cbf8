set port_times {
  test_en_i                      1282
  clk_o                          5341
  en_i                           1496
}
