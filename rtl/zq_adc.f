rtl/zq_pkg.sv
rtl/zq_split_add.sv
rtl/zq_macro_pkg.sv
rtl/zq_reset_seen.sv
rtl/zq_sync_cell.sv
rtl/zq_reset_sync.sv
rtl/zq_reset_edge.sv
rtl/zq_ram_1p.sv
rtl/zq_ram_1r1w.sv
rtl/zq_fifo.sv
rtl/zq_regfile.sv
rtl/zq_channel_map.sv
rtl/zq_counters.sv
rtl/zq_regfile_stats.sv
rtl/zq_regfile_adc.sv
rtl/zq_sample_ingress.sv
rtl/zq_nco_table.sv
rtl/zq_nco.sv
rtl/zq_mix_tone.sv
rtl/zq_nco_mixer.sv
rtl/zq_integrator.sv
rtl/zq_kernel_taps.sv
rtl/zq_kernel_tone.sv
rtl/zq_kernel_filter.sv
rtl/zq_adc_feedline.sv
rtl/zq_trig_select.sv
rtl/zq_trig_expander.sv
rtl/zq_time_counter.sv
rtl/zq_tagger_lookup.sv
rtl/zq_tagger_window.sv
rtl/zq_tagger_timer.sv
rtl/zq_tagger_handover.sv
rtl/zq_tagger_out_of_step.sv
rtl/zq_shot_tagger.sv
rtl/zq_epoch.sv
rtl/zq_param_read.sv
rtl/zq_param_flops.sv
rtl/zq_maxstar_table.sv
rtl/zq_likelihood.sv
rtl/zq_llr.sv
rtl/zq_lane.sv
rtl/zq_feedback.sv
rtl/zq_record_join.sv
rtl/zq_lane_merge.sv
rtl/zq_adc_lanes.sv
rtl/zq_boxplus_table.sv
rtl/zq_boxplus.sv
rtl/zq_prev_store.sv
rtl/zq_round_buffer.sv
rtl/zq_round_queue.sv
rtl/zq_frame_emitter.sv
rtl/zq_axis_skid.sv
rtl/zq_detector_assembler.sv
rtl/zq_stat_read.sv
rtl/zq_stat_store.sv
rtl/zq_stat_moments.sv
rtl/zq_stat_hist.sv
rtl/zq_stat_capture.sv
rtl/zq_cal_stats.sv
rtl/zq_core.sv
rtl/zq_adc_top.sv
