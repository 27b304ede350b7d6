array set opt $argv
foreach key {top reset sdc files out libs lefs dont_use rc threads} {
  if {![info exists opt($key)]} { error "synth.tcl: missing argument $key" }
}
set out $opt(out)

# libraries: standard cells first, they set the time unit
foreach lib $opt(libs) { read_liberty $lib }
set_dont_use $opt(dont_use)
foreach lef $opt(lefs) { read_lef $lef }
flow_source $opt(rc)
set_thread_count $opt(threads)

# sources from a flat file list
set fh [open $opt(files)]
set srcs {}
foreach word [split [read $fh] "\n"] {
  set word [string trim $word]
  if {$word eq ""} continue
  if {[regexp {^\+incdir\+(.*)$} $word -> dir]} {
    read_rtl -include $dir
  } elseif {[regexp {^(?:\+define\+|-D)(.*)$} $word -> def]} {
    read_rtl -define $def
  } elseif {[string match {[-+]*} $word]} {
    error "synth.tcl: option $word of the file list is not handled"
  } else {
    lappend srcs $word
  }
}
close $fh

# Units checked apart are read as black boxes, named by their parameters as
# the reference of the equivalence check names them.
set read_options {}
if {[info exists opt(params)]} {
  foreach param $opt(params) { lappend read_options -parameter $param }
}
if {[info exists opt(blackboxes)] && [llength $opt(blackboxes)] > 0} {
  foreach box $opt(blackboxes) { lappend read_options -blackbox $box }
  lappend read_options -boxes_by_parameters
}
read_rtl -top $opt(top) {*}$read_options $srcs

# Kept modules stay whole with the ports of the text, so that the equivalence
# check can take each as a box and prove it as a unit of its own.
if {[info exists opt(keep)] && [llength $opt(keep)] > 0} {
  set_keep_hierarchy -ports {*}$opt(keep)
}

set_design_rules -same_polarity
set_reset_inputs $opt(reset)
read_sdc $opt(sdc)
# Aim at 92% of the period. gatesyn sizes against its own layout estimate and trades any time
# to spare for area, so paths came out with no margin there and up to some 100 ps short by the
# ideal-clock figure with fan-out wires, which is also reported. The margin costs little area
# (0.2% on one feedline).
set_layout_estimate -figures {aim 0.92}
synthesize -stages $out/stages

# results
write_netlist $out/$opt(top).v
report_results > $out/results.rpt
report_checks -path_count 20 > $out/timing.rpt
report_checks -path_count 100000 -format end > $out/endpoints.rpt
report_cell_usage > $out/area.rpt
report_design_area >> $out/area.rpt
puts [format "worst slack: %.1f ps (ideal clock, wires by fan-out)" [worst_slack]]
