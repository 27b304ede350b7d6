-f rtl/zq_macros_sim.f
-f rtl/zq_adc_fe.f
+incdir+dv/unit/feedline
dv/unit/feedline/tb_zq_adc_feedline.sv
