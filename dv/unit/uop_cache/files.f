+incdir+dv/unit/uop_cache
dv/unit/uop_cache/tb_uq_check.sv
dv/unit/uop_cache/tb_uq_routine_flush.sv
dv/unit/uop_cache/tb_uq_split.sv
dv/unit/uop_cache/tb_uq_long_show.sv
