-f rtl/zq_macros_sim.f
rtl/zq_pkg.sv
-f rtl/zq_wrappers.f
rtl/zq_split_add.sv
rtl/zq_maxstar_table.sv
rtl/zq_likelihood.sv
rtl/zq_llr.sv
rtl/zq_lane.sv
rtl/zq_feedback.sv
rtl/zq_record_join.sv
rtl/zq_param_read.sv
rtl/zq_param_flops.sv
rtl/zq_lane_merge.sv
rtl/zq_adc_lanes.sv
dv/unit/join/tb_zq_adc_lanes.sv
