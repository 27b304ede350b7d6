rtl/zq_pkg.sv
rtl/zq_split_add.sv
rtl/zq_nco_table.sv
rtl/zq_nco.sv
rtl/zq_mix_tone.sv
rtl/zq_nco_mixer.sv
dv/unit/nco/tb_zq_nco_mixer.sv
