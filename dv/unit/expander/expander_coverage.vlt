`verilator_config
// The testbench drives its reset from the start-up block and from the
// reset-pulse process, which Verilator reports as two drivers.
lint_off -rule MULTIDRIVEN -file "*/dv/unit/expander/tb_zq_trig_expander.sv"
