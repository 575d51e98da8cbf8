# Whole-design elaboration check: no latch outside the clock gate, no loop, no undriven or multiply driven net
read_slang -f rtl/cfe_ifu.f rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_64x256.sv rtl/common/fakeram7_128x64.sv rtl/common/fakeram7_256x32.sv rtl/common/fakeregfile_64x64.sv --top cfe_ifu_top --keep-hierarchy -DSYNTHESIS
hierarchy -check -top cfe_ifu_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u cfe_clock_gate*/* %d
