[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
# PLANT THE FAULT
# The faulty filter is renamed so that both elaborate in one design.
exec -- sed -i "s/^\( *\)if (out_valid) begin$/\1if (!(out_valid)) begin/" gate/zq_kernel_filter.sv
exec -expect-stdout ^1$ -- grep -c "^ *if (!(out_valid)) begin$" gate/zq_kernel_filter.sv
exec -- sed -i "s/^module zq_kernel_filter$/module zq_kernel_filter_mutant/" gate/zq_kernel_filter.sv
exec -expect-stdout ^1$ -- grep -c "^module zq_kernel_filter_mutant$" gate/zq_kernel_filter.sv

# CLEAN AND FAULTY FILTER ON ONE BOXCAR STREAM
# The harness assumes the boxcar stream of the integrator and reset in the first cycle. The tap
# store and the tone datapaths are black boxes with free outputs, which removes both kernel RAMs
# and the multipliers. This is sound because the fault only changes the enable of out_bank_q,
# whose one reader is res_o.bank, and neither black box reads it.
read_slang -D SYNTHESIS --top m038_harness --blackboxed-module zq_kernel_taps --blackboxed-module zq_kernel_tone gold/zq_pkg.sv gold/zq_macro_pkg.sv gold/fakeram7_256x256.sv gold/zq_reset_edge.sv gold/zq_ram_1p.sv gold/zq_kernel_taps.sv gold/zq_kernel_tone.sv gold/zq_kernel_filter.sv gate/zq_kernel_filter.sv m038_harness.sv
hierarchy -top m038_harness
proc
flatten

# SHARED STATE
# Registers are split into bits so that opt_merge joins each register of the clean filter with its
# copy in the faulty one, which starts both from one state, as one chip would. The black boxes
# then see the same inputs in both and are joined too, so the two filters get the same taps and
# tone results. Only out_bank_q keeps two copies.
opt_dff
simplemap t:*dff*
opt_merge -share_all
select -assert-count 1 t:zq_kernel_taps
select -assert-count 8 t:zq_kernel_tone
opt -full

[files]
gold/zq_pkg.sv rtl/zq_pkg.sv
gold/zq_macro_pkg.sv rtl/zq_macro_pkg.sv
gold/fakeram7_256x256.sv rtl/macros/fakeram7_256x256.sv
gold/zq_reset_edge.sv rtl/zq_reset_edge.sv
gold/zq_ram_1p.sv rtl/zq_ram_1p.sv
gold/zq_kernel_taps.sv rtl/zq_kernel_taps.sv
gold/zq_kernel_tone.sv rtl/zq_kernel_tone.sv
gold/zq_kernel_filter.sv rtl/zq_kernel_filter.sv
gate/zq_kernel_filter.sv rtl/zq_kernel_filter.sv
m038_harness.sv dv/mutants/equiv/m038_harness.sv
