[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cfe_fv_ftq cfe_pkg.sv cfe_pred_pkg.sv cfe_ftq_pkg.sv cfe_ftq_redirect.sv cfe_ftq.sv cfe_ftq_props.sv cfe_fv_ftq.sv
setundef -anyconst
prep -top cfe_fv_ftq
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../../rtl/pkg/cfe_pkg.sv
../../rtl/pred/cfe_pred_pkg.sv
../../rtl/pred/cfe_ftq_pkg.sv
../../rtl/pred/cfe_ftq_redirect.sv
../../rtl/pred/cfe_ftq.sv
cfe_ftq_props.sv
cfe_fv_ftq.sv
