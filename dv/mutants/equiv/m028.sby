[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# PLANT THE FAULT
exec -- sed -i "s/\(old_q *<= *\)'0;/\1'1;/" gate/zq_channel_map.sv
exec -expect-stdout ^1$ -- grep -c "old_q *<= *'1;" gate/zq_channel_map.sv

# CLEAN REGISTER FILE
# The decode case becomes a ROM, and induction would treat its words as free state, so it is mapped to constants.
# Every register is compared except old_q, which differs only in the cycle after a reset.
read_slang -D SYNTHESIS --top zq_regfile gold/zq_pkg.sv gold/zq_regfile.sv gold/zq_regfile_stats.sv gold/zq_channel_map.sv gold/zq_counters.sv
prep -top zq_regfile
memory_map -rom-only
opt_dff
flatten
expose -dff t:$*dff* %co:+[Q] w:* %i w:u_channel_map.old_q %d
rename zq_regfile gold
design -stash gold

# FAULTY REGISTER FILE
read_slang -D SYNTHESIS --top zq_regfile gate/zq_pkg.sv gate/zq_regfile.sv gate/zq_regfile_stats.sv gate/zq_channel_map.sv gate/zq_counters.sv
prep -top zq_regfile
memory_map -rom-only
opt_dff
flatten
expose -dff t:$*dff* %co:+[Q] w:* %i w:u_channel_map.old_q %d
rename zq_regfile gate
design -copy-from gold -as gold gold

# MITER FROM RESET
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sim -clock in_clk_i -resetn in_rst_ni -rstlen 3 -n 2 -w miter

[files]
gold/zq_pkg.sv rtl/zq_pkg.sv
gold/zq_regfile.sv rtl/zq_regfile.sv
gold/zq_regfile_stats.sv rtl/zq_regfile_stats.sv
gold/zq_channel_map.sv rtl/zq_channel_map.sv
gold/zq_counters.sv rtl/zq_counters.sv
gate/zq_pkg.sv rtl/zq_pkg.sv
gate/zq_regfile.sv rtl/zq_regfile.sv
gate/zq_regfile_stats.sv rtl/zq_regfile_stats.sv
gate/zq_channel_map.sv rtl/zq_channel_map.sv
gate/zq_counters.sv rtl/zq_counters.sv
