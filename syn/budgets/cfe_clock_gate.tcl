set port_times {
  clk_o                      5177
  en_i                       1487
  test_en_i                  1280
}
