proc signoff_line { file name value } {
  puts $file [format "%-22s %s" $name $value]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# CELLS AND AREA
set physical_only [find_physical_only_masters]
set cells 0
set registers 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr cells
    set cell_area [expr { $cell_area + $area }]
    if { [$master isSequential] } {
      incr registers
    }
  }
}
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / $dbu / $dbu }]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_report] } {
  set drc_file [open $drc_report]
  set violations [regexp -all -line {^\s*violation type:} [read $drc_file]]
  close $drc_file
} else {
  set violations "missing"
}

# TIMING
# Slack per corner on the extracted parasitics that the final report read.
set slack {}
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    dict set slack $corner $check [format "%.1f" [worst_slack $flag -corner $corner]]
  }
}

# RETAINED MACROS
# A fault fails the run, once the report is written.
source [file join [file dirname [info script]] pnr_retained_macros.tcl]
set retained [retained_macro_check $::env(RETAINED_MACROS)]

# REPORT
set file [open $::env(REPORTS_DIR)/signoff.rpt w]
signoff_line $file unit $::env(DESIGN_NAME)
signoff_line $file cells $cells
signoff_line $file registers $registers
signoff_line $file macros $macros
signoff_line $file cell_area_um2 [format "%.1f" $cell_area]
signoff_line $file macro_area_um2 [format "%.1f" $macro_area]
signoff_line $file die_area_um2 [format "%.1f" $die_area]
foreach corner $::env(CORNERS) {
  foreach check {setup hold} {
    signoff_line $file "${check}_slack_${corner}_ps" [dict get $slack $corner $check]
  }
}
signoff_line $file drc_violations $violations
signoff_line $file unrouted_nets $unrouted
signoff_line $file retained_macros [dict get $retained macros]
signoff_line $file retained_macro_flops [dict get $retained flops]
signoff_line $file retained_async_drivers [dict get $retained faults]
close $file

if { [dict get $retained faults] > 0 } {
  error "[dict get $retained faults] asynchronous drivers of retained macro pins"
}
