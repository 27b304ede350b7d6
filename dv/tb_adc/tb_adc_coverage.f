dv/tb/tb_cover_units.sv
dv/tb_adc/tb_adc_cover.sv
