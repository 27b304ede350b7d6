-f rtl/zq_macros_sim.f
-f rtl/zq_iq.f
+incdir+dv/unit/swap
dv/unit/swap/tb_zq_swap.sv
