rtl/zq_pkg.sv
-f rtl/zq_wrappers.f
-f rtl/zq_macros_sim.f
rtl/zq_trig_expander.sv
dv/unit/expander/tb_zq_trig_expander.sv
