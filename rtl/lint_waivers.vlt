`verilator_config

// The package holds both builds' definitions, so the IQ build's lint sees the ADC build's
// configuration and front-end constants unused.
lint_off -rule UNUSEDPARAM -file "*/zq_pkg.sv"

// Assertions read the reset, before and after the synchronizer, in disable iff and in checker
// flops, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*/zq_sync_cell.sv"
