-f rtl/zq_macros_sim.f
rtl/zq_pkg.sv
rtl/zq_split_add.sv
rtl/zq_macro_pkg.sv
rtl/zq_ram_1p.sv
rtl/zq_ram_1r1w.sv
rtl/zq_stat_read.sv
rtl/zq_stat_store.sv
rtl/zq_stat_moments.sv
rtl/zq_stat_hist.sv
rtl/zq_stat_capture.sv
rtl/zq_cal_stats.sv
dv/unit/stats/tb_zq_cal_stats.sv
