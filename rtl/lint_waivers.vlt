`verilator_config

// The ADC build's configuration is defined beside the IQ build's, and no ADC top exists yet.
lint_off -rule UNUSEDPARAM -file "*/zq_pkg.sv" -match "*ZqCfgAdc*"

// Assertions read the reset, before and after the synchronizer, in disable iff and in checker
// flops, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*/zq_sync_cell.sv"
