rtl/zq_pkg.sv
rtl/zq_split_add.sv
rtl/zq_time_counter.sv
rtl/zq_tagger_lookup.sv
rtl/zq_tagger_window.sv
rtl/zq_tagger_timer.sv
rtl/zq_tagger_handover.sv
rtl/zq_tagger_out_of_step.sv
rtl/zq_shot_tagger.sv
rtl/zq_epoch.sv
dv/unit/tagger/tb_zq_shot_tagger.sv
dv/unit/tagger/tb_zq_shot_tagger_adc.sv
