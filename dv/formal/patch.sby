[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cfe_fv_patch cfe_pkg.sv cfe_ucode_pkg.sv cfe_ram_pkg.sv cfe_ram_1p.sv cfe_ucode_rom.sv cfe_patch_cam.sv cfe_patch_apb.sv cfe_patch.sv cfe_useq.sv cfe_patch_props.sv cfe_useq_props.sv cfe_fv_patch.sv
setundef -anyconst
prep -top cfe_fv_patch
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../../rtl/pkg/cfe_pkg.sv
../../rtl/ucode/cfe_ucode_pkg.sv
../../rtl/common/cfe_ram_pkg.sv
../../rtl/common/cfe_ram_1p.sv
../../rtl/ucode/cfe_ucode_rom.sv
../../rtl/ucode/cfe_patch_cam.sv
../../rtl/ucode/cfe_patch_apb.sv
../../rtl/ucode/cfe_patch.sv
../../rtl/ucode/cfe_useq.sv
cfe_patch_props.sv
cfe_useq_props.sv
cfe_fv_patch.sv
