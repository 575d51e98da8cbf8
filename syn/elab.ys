# Whole-design elaboration check: no latch outside the clock gate, no loop, no undriven or multiply driven net
read_slang -f rtl/cfe_ifu.f --top cfe_ifu_top --keep-hierarchy -DSYNTHESIS
hierarchy -check -top cfe_ifu_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u cfe_clock_gate*/* %d
