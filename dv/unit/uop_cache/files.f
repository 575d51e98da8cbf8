dv/unit/uop_cache/tb_uq_check.sv
