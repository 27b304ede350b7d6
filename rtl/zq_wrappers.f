rtl/zq_reset_seen.sv
rtl/zq_macro_pkg.sv
rtl/zq_sync_cell.sv
rtl/zq_reset_sync.sv
rtl/zq_reset_edge.sv
rtl/zq_ram_1p.sv
rtl/zq_ram_1r1w.sv
rtl/zq_fifo.sv
