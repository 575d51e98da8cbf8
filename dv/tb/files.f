dv/tb/cfe_tb_mem_pkg.sv
dv/tb/cfe_ref_decode_pkg.sv
dv/tb/cfe_ref_model_pkg.sv
dv/tb/cfe_axi_l2_bfm.sv
dv/tb/cfe_ptw_bfm.sv
dv/tb/cfe_apb_bfm.sv
dv/tb/cfe_backend_bfm.sv
dv/tb/cfe_tb_feature.sv
dv/tb/cfe_tb_first_block.sv
dv/tb/cfe_tb_top.sv
dv/formal/cfe_uop_queue_props.sv
dv/formal/cfe_icache_mshr_props.sv
dv/formal/cfe_ftq_props.sv
dv/formal/cfe_uc_store_props.sv
dv/formal/cfe_patch_props.sv
dv/formal/cfe_useq_props.sv
dv/tb/cfe_tb_cover.sv
dv/tb/cfe_tb_cover_apb.sv
dv/tb/cfe_tb_subset.sv
dv/tb/cfe_tb_patch_check.sv
