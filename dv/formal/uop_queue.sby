[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 7
cover: mode cover
cover: depth 8

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cfe_fv_uop_queue cfe_pkg.sv cfe_fv_pkg.sv cfe_fifo.sv cfe_ram_pkg.sv cfe_ram_1r1w.sv cfe_uop_queue_store.sv cfe_uop_queue.sv cfe_uop_queue_props.sv cfe_fv_uop_queue.sv
setundef -anyconst
prep -top cfe_fv_uop_queue
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../../rtl/pkg/cfe_pkg.sv
../../rtl/common/cfe_fifo.sv
../../rtl/common/cfe_ram_pkg.sv
../../rtl/common/cfe_ram_1r1w.sv
cfe_fv_pkg.sv
../../rtl/uop/cfe_uop_queue_store.sv
../../rtl/uop/cfe_uop_queue.sv
cfe_uop_queue_props.sv
cfe_fv_uop_queue.sv
