`verilator_config
// coverage counts the synthesizable RTL only
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/macros/*"
