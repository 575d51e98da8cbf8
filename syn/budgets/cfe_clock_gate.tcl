set port_times {
  en_i                           1354
  test_en_i                      1280
  clk_o                          5355
}
