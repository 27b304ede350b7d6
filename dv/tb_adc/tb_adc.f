-f rtl/zq_macros_sim.f
-f rtl/zq_adc.f
+incdir+dv/tb_adc
dv/tb_adc/tb_adc_pkg.sv
dv/tb/tb_axil_master.sv
dv/tb/tb_sink_pkg.sv
dv/tb/tb_axis_sink.sv
dv/tb_adc/tb_adc_top.sv
