`verilator_config
// The testbench forces the word counter near its wrap, which Verilator
// reports as a second driver of those registers.
lint_off -rule MULTIDRIVEN -file "*/rtl/zq_sample_ingress.sv"
