-f rtl/zq_macros_sim.f
rtl/zq_pkg.sv
rtl/zq_macro_pkg.sv
rtl/zq_reset_seen.sv
rtl/zq_reset_edge.sv
rtl/zq_ram_1p.sv
rtl/zq_kernel_taps.sv
rtl/zq_kernel_tone.sv
rtl/zq_kernel_filter.sv
dv/unit/kernel/tb_zq_kernel_filter.sv
