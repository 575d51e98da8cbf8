rtl/pkg/cfe_pkg.sv
rtl/common/cfe_ram_1p.sv
rtl/common/cfe_ram_1r1w.sv
rtl/common/cfe_clock_gate.sv
rtl/common/cfe_fifo.sv
rtl/pred/cfe_ftq.sv
rtl/fetch/cfe_icache.sv
rtl/decode/cfe_predecode.sv
rtl/decode/cfe_decode.sv
rtl/uop/cfe_uop_cache.sv
rtl/uop/cfe_uop_queue.sv
rtl/ucode/cfe_useq.sv
rtl/ucode/cfe_patch.sv
rtl/top/cfe_ifu_top.sv
