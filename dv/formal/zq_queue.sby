[tasks]
order
order_reach
frame frame_properties
frame_pdr frame_properties
cover

[options]
order: mode prove
order: depth 1
order_reach: mode bmc
order_reach: depth 27
frame: mode bmc
frame: depth 43
frame_pdr: mode prove
cover: mode cover
cover: depth 96

[engines]
order: smtbmc bitwuzla
order_reach: abc bmc3
frame: abc bmc3
frame_pdr: abc pdr
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS --top zq_queue_harness -G Order=1 -G Induct=1 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_fifo.sv zq_prev_store.sv zq_boxplus_table.sv zq_boxplus.sv zq_round_queue.sv zq_frame_emitter.sv zq_queue_harness.sv
order_reach: read_slang -D SYNTHESIS --top zq_queue_harness -G Order=1 -G Induct=0 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_fifo.sv zq_prev_store.sv zq_boxplus_table.sv zq_boxplus.sv zq_round_queue.sv zq_frame_emitter.sv zq_queue_harness.sv
cover: read_slang -D SYNTHESIS --top zq_queue_harness -G Order=1 -G Induct=0 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_fifo.sv zq_prev_store.sv zq_boxplus_table.sv zq_boxplus.sv zq_round_queue.sv zq_frame_emitter.sv zq_queue_harness.sv
frame_properties: read_slang -D SYNTHESIS --top zq_queue_harness -G Order=0 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_fifo.sv zq_prev_store.sv zq_boxplus_table.sv zq_boxplus.sv zq_round_queue.sv zq_frame_emitter.sv zq_queue_harness.sv
hierarchy -top zq_queue_harness
proc
flatten
memory
opt -full

[files]
rtl/zq_pkg.sv
rtl/zq_macro_pkg.sv
rtl/zq_ram_1r1w.sv
rtl/zq_fifo.sv
rtl/zq_prev_store.sv
rtl/zq_boxplus_table.sv
rtl/zq_boxplus.sv
rtl/zq_round_queue.sv
rtl/zq_frame_emitter.sv
dv/formal/zq_queue_harness.sv
