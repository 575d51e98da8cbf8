[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 24
cover: mode cover
cover: depth 12

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cfe_fv_icache_mshr cfe_pkg.sv cfe_icache_mshr.sv cfe_icache_mshr_props.sv cfe_fv_icache_mshr.sv
prep -top cfe_fv_icache_mshr
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../../rtl/pkg/cfe_pkg.sv
../../rtl/fetch/cfe_icache_mshr.sv
cfe_icache_mshr_props.sv
cfe_fv_icache_mshr.sv
