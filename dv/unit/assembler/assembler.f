-f rtl/zq_macros_sim.f
rtl/zq_pkg.sv
-f rtl/zq_wrappers.f
rtl/zq_boxplus_table.sv
rtl/zq_boxplus.sv
rtl/zq_prev_store.sv
rtl/zq_round_buffer.sv
rtl/zq_round_queue.sv
rtl/zq_frame_emitter.sv
rtl/zq_axis_skid.sv
rtl/zq_detector_assembler.sv
+incdir+dv/unit/assembler
dv/unit/assembler/tb_zq_assembler_pkg.sv
dv/unit/assembler/tb_zq_detector_assembler.sv
