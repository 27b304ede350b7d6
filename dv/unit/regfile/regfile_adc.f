rtl/zq_pkg.sv
rtl/zq_counters.sv
rtl/zq_channel_map.sv
rtl/zq_reset_seen.sv
rtl/zq_regfile_stats.sv
rtl/zq_regfile_adc.sv
rtl/zq_regfile.sv
+incdir+dv/unit/regfile
dv/unit/regfile/tb_zq_regfile_adc.sv
