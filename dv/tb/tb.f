-f rtl/zq_macros_sim.f
-f rtl/zq_iq.f
+incdir+dv/tb
dv/tb/tb_sink_pkg.sv
dv/tb/tb_pkg.sv
dv/tb/tb_stats_pkg.sv
dv/tb/tb_axil_master.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_top.sv
