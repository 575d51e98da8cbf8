set port_times {
  test_en_i                      1286
  clk_o                          5172
  en_i                           1506
}
