[tasks]
order
frame
frame_pdr frame

[options]
~frame_pdr: mode bmc
frame_pdr: mode prove
order: depth 27
frame: depth 43

[engines]
~frame_pdr: abc bmc3
frame_pdr: abc pdr

[script]
order: read_slang -D SYNTHESIS --top zq_queue_harness -G Order=1 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_fifo.sv zq_prev_store.sv zq_boxplus_table.sv zq_boxplus.sv zq_round_queue.sv zq_frame_emitter.sv zq_queue_harness.sv
frame: read_slang -D SYNTHESIS --top zq_queue_harness -G Order=0 zq_pkg.sv zq_macro_pkg.sv zq_ram_1r1w.sv zq_fifo.sv zq_prev_store.sv zq_boxplus_table.sv zq_boxplus.sv zq_round_queue.sv zq_frame_emitter.sv zq_queue_harness.sv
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
