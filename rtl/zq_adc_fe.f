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
