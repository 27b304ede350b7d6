-f rtl/zq_macros_sim.f
+incdir+dv/unit/lane
rtl/zq_pkg.sv
rtl/zq_split_add.sv
rtl/zq_macro_pkg.sv
rtl/zq_ram_1p.sv
rtl/zq_maxstar_table.sv
rtl/zq_likelihood.sv
rtl/zq_llr.sv
rtl/zq_param_read.sv
rtl/zq_param_bank.sv
rtl/zq_lane.sv
rtl/zq_reset_seen.sv
rtl/zq_feedback.sv
dv/unit/lane/tb_zq_lane.sv
