set port_times {
  en_i                           1327
  test_en_i                      1280
  clk_o                          5355
}
