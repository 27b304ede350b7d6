rtl/zq_pkg.sv
rtl/zq_trig_select.sv
dv/unit/expander/tb_zq_trig_select.sv
