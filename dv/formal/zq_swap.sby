[tasks]
iq prove
adc prove
cover_iq iq covers
cover_adc adc covers

[options]
prove: mode prove
prove: depth 4
covers: mode cover
covers: depth 24

[engines]
smtbmc yices

[script]
iq: read_slang -D SYNTHESIS --top zq_swap_harness -G Hold=1 -G Bound=1 -G Iq=1 zq_pkg.sv zq_epoch.sv zq_swap_harness.sv
# The windows of the ADC build are scaled down from 1,240 cycles to 6.
adc: read_slang -D SYNTHESIS --top zq_swap_harness -G Hold=6 -G Bound=6 -G Iq=0 zq_pkg.sv zq_epoch.sv zq_swap_harness.sv
hierarchy -top zq_swap_harness
proc
flatten
opt -full

[files]
rtl/zq_pkg.sv
rtl/zq_epoch.sv
dv/formal/zq_swap_harness.sv
