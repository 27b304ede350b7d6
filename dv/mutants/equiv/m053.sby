[options]
mode prove
# The outputs can differ only after a read with fw_state_q at 3, and fw_state_q was loaded by the
# read request the cycle before, which the harness keeps off state 3. Two steps reach back to that
# request. With one step the induction starts from a free fw_state_q of 3 and fails.
depth 2

[engines]
smtbmc bitwuzla

[script]
# PLANT THE FAULT
# The faulty unit is renamed so that both elaborate in one design.
exec -- sed -i "s/^\( *\)fw_rdata_d = '0;$/\1fw_rdata_d = '1;/" gate/zq_param_read.sv
exec -expect-stdout ^1$ -- grep -c "^ *fw_rdata_d = '1;$" gate/zq_param_read.sv
exec -- sed -i "s/^module zq_param_read$/module zq_param_read_mutant/" gate/zq_param_read.sv
exec -expect-stdout ^1$ -- grep -c "^module zq_param_read_mutant$" gate/zq_param_read.sv

# CLEAN AND FAULTY UNIT ON ONE REQUEST STREAM
# The harness assumes reset in the first cycle and no firmware request for state 3. The store's
# words are free inputs shared by both units, so the proof holds for the SRAM and the flop banks.
read_slang -D SYNTHESIS --top m053_harness gold/zq_pkg.sv gold/zq_param_read.sv gate/zq_param_read.sv m053_harness.sv
hierarchy -top m053_harness
proc
flatten

# SHARED STATE
# Unpacked arrays may come in as memories, which opt_merge cannot join, so they are mapped to flops.
memory
# Registers are split into bits so that opt_merge joins each register of the clean unit with its
# copy in the faulty one, which starts both from one state, as one chip would. Only the firmware
# read data register keeps two copies, since the fault changes its input.
opt_dff
simplemap t:*dff*
opt_merge -share_all
opt -full

[files]
gold/zq_pkg.sv rtl/zq_pkg.sv
gold/zq_param_read.sv rtl/zq_param_read.sv
gate/zq_param_read.sv rtl/zq_param_read.sv
m053_harness.sv dv/mutants/equiv/m053_harness.sv
