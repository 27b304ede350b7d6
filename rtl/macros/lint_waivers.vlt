`verilator_config
// behavioural models of the ASAP7 SRAM macros: simulation only, never synthesized
lint_off -file "*rtl/macros/*"
