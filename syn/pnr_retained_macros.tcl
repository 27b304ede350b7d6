# DRIVERS OF RETAINED MACROS
# A macro whose contents survive reset must see its write pins change only just
# after a clock edge. Every input pin of such a macro but its clock is traced
# back through combinational cells to the cells that drive it. A driver fails
# the check if its output can change between clock edges: a flop named as one
# with a set or clear, a cell whose Liberty has a timing arc into an output from
# a pin that is not its clock (a clear, a preset or a transparent latch), or an
# input port. Another macro and a constant are accepted.

namespace eval retained {
  variable async_names {ASYNC_DFF* DFFAS* DFFAR*}
  variable reasons
  array set reasons {}
}

# Why the outputs of a master can change between clock edges, or "" if they cannot
proc retained::master_reason { master } {
  variable async_names
  variable reasons
  set name [$master getName]
  if { [info exists reasons($name)] } {
    return $reasons($name)
  }

  set reason ""
  foreach pattern $async_names {
    if { [string match $pattern $name] } {
      set reason "named $pattern"
    }
  }

  set cells [get_lib_cells -quiet */$name]
  if { $reason eq "" && [llength $cells] == 0 } {
    set reason "no Liberty cell"
  }
  if { $reason eq "" } {
    set cell [lindex $cells 0]
    foreach pin [get_lib_pins -of_objects $cell] {
      set pin_name [get_name $pin]
      set direction($pin_name) [get_property $pin direction]
      set clock($pin_name) [get_property $pin is_register_clock]
    }
    foreach arc [concat {*}[get_timing_edges -of_objects $cell]] {
      if { ![regexp {^\S+ (\S+) -> (\S+)$} [get_property $arc full_name] -> from to] } {
        continue
      }
      if { ![info exists direction($from)] || ![info exists direction($to)] } {
        continue
      }
      if { $direction($from) eq "input" && !$clock($from) && $direction($to) eq "output" } {
        set reason "Liberty arc $from -> $to"
        break
      }
    }
  }

  set reasons($name) $reason
  return $reason
}

# Pins of an instance that can make it write: every signal input but its clocks
proc retained::write_pins { inst } {
  set clocks {}
  set cell [lindex [get_lib_cells -quiet */[[$inst getMaster] getName]] 0]
  if { $cell ne "" } {
    foreach pin [get_lib_pins -of_objects $cell] {
      if { [get_property $pin is_register_clock] } {
        lappend clocks [get_name $pin]
      }
    }
  }
  set pins {}
  foreach iterm [$inst getITerms] {
    if { [$iterm isInputSignal] && [[$iterm getMTerm] getName] ni $clocks } {
      lappend pins $iterm
    }
  }
  return $pins
}

# Traces the write pins of one macro. Returns the driving flops, the driving
# macros and a list of faults, each {driver reason}.
proc retained::trace_macro { macro } {
  set flops [dict create]
  set macros [dict create]
  set faults {}
  set seen_nets [dict create]
  set seen_faults [dict create]
  set nets {}
  foreach iterm [write_pins $macro] {
    set net [$iterm getNet]
    if { $net ne "NULL" } {
      lappend nets $net
    }
  }

  while { [llength $nets] > 0 } {
    set net [lindex $nets end]
    set nets [lreplace $nets end end]
    set net_name [$net getName]
    if { [dict exists $seen_nets $net_name] } {
      continue
    }
    dict set seen_nets $net_name 1

    foreach bterm [$net getBTerms] {
      if { [$bterm getIoType] in {INPUT INOUT} } {
        set port "port [$bterm getName]"
        if { ![dict exists $seen_faults $port] } {
          dict set seen_faults $port 1
          lappend faults [list $port "input port"]
        }
      }
    }

    foreach driver [$net getITerms] {
      if { ![$driver isOutputSignal] } {
        continue
      }
      set inst [$driver getInst]
      set inst_name [$inst getName]
      set master [$inst getMaster]
      if { [$master isBlock] || [$master isSequential] } {
        if { [$master isBlock] } {
          dict set macros $inst_name 1
        } else {
          dict set flops $inst_name 1
        }
        set reason [master_reason $master]
        if { $reason ne "" && ![dict exists $seen_faults $inst_name] } {
          dict set seen_faults $inst_name 1
          lappend faults [list "$inst_name ([$master getName])" $reason]
        }
        continue
      }
      # combinational: on to the nets of its inputs
      foreach input [$inst getITerms] {
        if { [$input isInputSignal] && [$input getNet] ne "NULL" } {
          lappend nets [$input getNet]
        }
      }
    }
  }
  return [list [dict size $flops] [dict size $macros] $faults]
}

# Checks every macro whose instance name matches one of the patterns, prints a
# line per macro and per fault, and returns a dict with the counts.
proc retained_macro_check { patterns } {
  set block [ord::get_db_block]
  set checked 0
  set flops 0
  set faults 0
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    set name [$inst getName]
    set match 0
    foreach pattern $patterns {
      if { [string match $pattern $name] } {
        set match 1
      }
    }
    if { !$match } {
      continue
    }
    lassign [retained::trace_macro $inst] macro_flops macro_macros macro_faults
    incr checked
    incr flops $macro_flops
    incr faults [llength $macro_faults]
    puts [format "retained macro %s: %d driving flops checked, %d macros, %d asynchronous" \
      $name $macro_flops $macro_macros [llength $macro_faults]]
    foreach fault $macro_faults {
      puts [format "  asynchronous driver %s: %s" {*}$fault]
    }
  }
  return [dict create macros $checked flops $flops faults $faults]
}
