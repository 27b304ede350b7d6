[tasks]
slots
arrivals
abandoned
cover

[options]
slots: mode bmc
arrivals: mode bmc
abandoned: mode bmc
cover: mode cover
# The third owner of a slot is handed over by cycle 10.
depth 12

[engines]
smtbmc bitwuzla

[script]
slots: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=1 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
arrivals: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=2 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
abandoned: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=3 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
cover: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=0 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
hierarchy -top zq_round_buffer_harness
proc
flatten
memory
opt -full

[files]
rtl/zq_pkg.sv
rtl/zq_macro_pkg.sv
rtl/zq_ram_1r1w.sv
rtl/zq_round_buffer.sv
dv/formal/zq_round_buffer_harness.sv
