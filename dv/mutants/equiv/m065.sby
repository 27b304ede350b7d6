[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# PLANT THE FAULT
exec -- sed -i "s/^\( *\)in_step_q <= '0;$/\1in_step_q <= '1;/" gate/zq_tagger_out_of_step.sv
exec -expect-stdout ^1$ -- grep -c "^ *in_step_q <= '1;$" gate/zq_tagger_out_of_step.sv

# CLEAN UNIT
# Every register is compared except in_step_q, which differs only in reset and in the cycle after
# it, when every count is 0 in both units.
read_slang -D SYNTHESIS --top zq_tagger_out_of_step gold/zq_pkg.sv gold/zq_tagger_out_of_step.sv
prep -top zq_tagger_out_of_step
flatten
expose -dff t:$*dff* %co:+[Q] w:* %i w:in_step_q %d
rename zq_tagger_out_of_step gold
design -stash gold

# FAULTY UNIT
read_slang -D SYNTHESIS --top zq_tagger_out_of_step gate/zq_pkg.sv gate/zq_tagger_out_of_step.sv
prep -top zq_tagger_out_of_step
flatten
expose -dff t:$*dff* %co:+[Q] w:* %i w:in_step_q %d
rename zq_tagger_out_of_step gate
design -copy-from gold -as gold gold

# MITER FROM RESET
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sim -clock in_clk_i -resetn in_rst_ni -rstlen 3 -n 2 -w miter

[files]
gold/zq_pkg.sv rtl/zq_pkg.sv
gold/zq_tagger_out_of_step.sv rtl/zq_tagger_out_of_step.sv
gate/zq_pkg.sv rtl/zq_pkg.sv
gate/zq_tagger_out_of_step.sv rtl/zq_tagger_out_of_step.sv
