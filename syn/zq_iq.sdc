# ps, 600 MHz
set clk_period 1667
set in_max  [expr {0.30 * $clk_period}]
set in_min  [expr {0.05 * $clk_period}]
set out_max [expr {0.30 * $clk_period}]
set out_min [expr {0.05 * $clk_period}]

create_clock -name clk_i -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set_input_delay  -max $in_max  -clock clk_i $inputs
set_input_delay  -min $in_min  -clock clk_i $inputs
set_output_delay -max $out_max -clock clk_i [all_outputs]
set_output_delay -min $out_min -clock clk_i [all_outputs]

# A block with its own reset synchronizer takes rst_ni asynchronously, so
# that port is not timed. A unit gets the synchronized reset, and its release
# is timed by recovery and removal checks against the port delays.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
