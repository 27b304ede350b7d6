dv/tb/tb_cover_units.sv
dv/tb/tb_cover.sv
