set pin_layer M4
set access_layer M5

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set access_layer_db [$tech findLayer $access_layer]
lassign [[$block findTrackGrid $access_layer_db] getGridPatternX 0] \
  access_origin access_count access_step
lassign [[$block findTrackGrid [$tech findLayer $pin_layer]] getGridPatternY 0] \
  pin_origin pin_count pin_step

proc track_shift { position origin step } {
  set shift [expr { ($origin - $position) % $step }]
  if { $shift > $step / 2 } {
    set shift [expr { $shift - $step }]
  }
  return $shift
}

proc pin_boxes { inst layer } {
  set boxes {}
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] ne "SIGNAL" } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        if { [[$shape getTechLayer] getName] eq $layer } {
          lappend boxes [$iterm getBBox]
          break
        }
      }
    }
  }
  return $boxes
}

set moved 0
set blocked 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set boxes [pin_boxes $inst $pin_layer]
  if { [llength $boxes] == 0 } {
    continue
  }

  # PIN ALIGNMENT
  # The pins of the register file macros lie 24 nm from the macro's own M4
  # supply stripes, and a V4 landing on a pin spills over that gap. Each macro
  # moves by under one track so that its pins sit on M4 tracks and halfway
  # between M5 tracks, which keeps every via off the pins.
  set box [lindex $boxes 0]
  set dx [track_shift [expr { ([$box xMin] + [$box xMax]) / 2 }] \
    [expr { $access_origin + $access_step / 2 }] $access_step]
  set dy [track_shift [expr { ([$box yMin] + [$box yMax]) / 2 }] $pin_origin $pin_step]
  if { $dx != 0 || $dy != 0 } {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr { $x + $dx }] [expr { $y + $dy }]
    $inst setPlacementStatus $status
    incr moved
  }

  # ACCESS BLOCKAGE
  # With the via on the first M5 track outside, the router still lengthened
  # pins inward against the stripes. M5 is blocked over the pin column and that
  # track, so each pin leaves on M4 as far as the second track.
  set boxes [pin_boxes $inst $pin_layer]
  set pins_x_min [tcl::mathfunc::min {*}[lmap box $boxes { $box xMin }]]
  set pins_x_max [tcl::mathfunc::max {*}[lmap box $boxes { $box xMax }]]
  set pins_y_min [tcl::mathfunc::min {*}[lmap box $boxes { $box yMin }]]
  set pins_y_max [tcl::mathfunc::max {*}[lmap box $boxes { $box yMax }]]
  set macro_box [$inst getBBox]
  set outside [expr { $access_step / 2 }]
  set inside [expr { 2 * $access_step }]
  if { $pins_x_min - [$macro_box xMin] <= [$macro_box xMax] - $pins_x_max } {
    set x_low [expr { [$macro_box xMin] - $outside }]
    set x_high [expr { [$macro_box xMin] + $inside }]
  } else {
    set x_low [expr { [$macro_box xMax] - $inside }]
    set x_high [expr { [$macro_box xMax] + $outside }]
  }
  odb::dbObstruction_create $block $access_layer_db $x_low [expr { $pins_y_min - $access_step }] \
    $x_high [expr { $pins_y_max + $access_step }]
  incr blocked
}
puts "Moved $moved macros onto the pin tracks and blocked $access_layer along $blocked pin edges."
