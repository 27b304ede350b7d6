rtl/zq_pkg.sv
rtl/zq_counters.sv
dv/unit/counters/tb_zq_counters.sv
