[tasks]
slots
writes adc part4 short
arrivals adc part2 short
abandoned adc part3 short
cover adc part0 short
writes_long adc part4 long
arrivals_long adc part2 long
abandoned_long adc part3 long
iq iq_build
iq_kept iq_build iq_part2
iq_kept_long iq_build iq_part2
iq_cover iq_build

[options]
slots: mode prove
part4: mode bmc
part2: mode bmc
part3: mode bmc
part0: mode cover
# The third owner of a slot is handed over by cycle 10.
short: depth 12
long: depth 13
iq: mode prove
iq_kept: mode bmc
iq_kept: depth 7
iq_kept_long: mode bmc
iq_kept_long: depth 8
iq_cover: mode cover
iq_cover: depth 8

[engines]
adc: smtbmc bitwuzla
slots: abc pdr
iq: abc pdr
iq_part2: abc bmc3
iq_cover: smtbmc bitwuzla

[script]
slots: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=1 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
part2: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=2 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
part4: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=4 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
part3: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=3 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
part0: read_slang -D SYNTHESIS --top zq_round_buffer_harness -G Part=0 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_harness.sv
iq: read_slang -D SYNTHESIS --top zq_round_buffer_iq_harness -G Part=1 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_iq_harness.sv
iq_part2: read_slang -D SYNTHESIS --top zq_round_buffer_iq_harness -G Part=2 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_iq_harness.sv
iq_cover: read_slang -D SYNTHESIS --top zq_round_buffer_iq_harness -G Part=0 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_round_buffer.sv zq_round_buffer_iq_harness.sv
adc: hierarchy -top zq_round_buffer_harness
slots: hierarchy -top zq_round_buffer_harness
iq_build: hierarchy -top zq_round_buffer_iq_harness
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
dv/formal/zq_round_buffer_iq_harness.sv
dv/formal/zq_round_buffer_model.svh
