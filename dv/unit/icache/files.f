dv/unit/icache/tb_icache_env.sv
