-f rtl/zq_wrappers.f
-f rtl/zq_macros_sim.f
dv/unit/wrappers/tb_zq_fifo.sv
dv/unit/wrappers/tb_zq_ram.sv
dv/unit/wrappers/tb_zq_reset_sync.sv
dv/unit/wrappers/tb_zq_wrappers.sv
