`verilator_config
// coverage counts the synthesizable RTL only
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/macros/*"

// The testbenches keep their shared tasks out of line, and these write the testbench's state
// and, with non-blocking assignments, the agents' outputs. The note "Verification" (section
// "The coverage run") gives what was checked.
lint_off -rule IMPURE -file "*/dv/*"
