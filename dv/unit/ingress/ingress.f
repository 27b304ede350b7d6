rtl/zq_pkg.sv
rtl/zq_split_add.sv
-f rtl/zq_wrappers.f
-f rtl/zq_macros_sim.f
rtl/zq_sample_ingress.sv
rtl/zq_integrator.sv
dv/unit/ingress/tb_zq_sample_ingress.sv
