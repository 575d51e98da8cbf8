dv/tb/cfe_tb_cover_apb.sv
