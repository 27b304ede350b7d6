# HOLD REPAIR
# Ports take their minimum input delay against the ideal clock, while the
# clock reaches a unit's registers 250 to 300 ps late at the slow corner. A
# unit whose inputs go straight into wide registers then needs more hold
# buffers than the repair after clock tree synthesis allows itself, so the
# repair is run again here with a larger buffer allowance.
if { [worst_slack -min] < 0 } {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 80 -verbose
  detailed_placement
  check_placement -verbose
}
