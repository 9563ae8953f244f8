# A rerun on a finished layout loads it as the final report does.
if { [[ord::get_db] getChip] eq "NULL" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] in $physical } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.2f" $area]

# UNROUTED NETS
# A signal net with two or more pins and no wire was left unrouted.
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
puts $report "unrouted_nets $unrouted"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    puts $report [format "%s %s worst_slack %.1f" $corner $check \
      [worst_slack -corner $corner $min_max]]
    puts $report [format "%s %s total_negative_slack %.1f" $corner $check \
      [total_negative_slack -corner $corner $min_max]]
  }
}

# REGISTER CLOCK ARRIVAL
# The earliest and latest clock arrival at a register of the layout, per
# corner. The array takes its input launch from those of the dot unit.
foreach corner $::env(CORNERS) {
  # The body runs inside the proc, so the corner is substituted here.
  sta::with_output_to_variable latency \
    [list report_clock_latency -include_internal_latency -scenes $corner -digits 3]
  if { ![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $latency -> early late] } {
    error "pnr_corners.tcl: no clock latency of corner $corner in:\n$latency"
  }
  puts $report [format "%s register_clock_arrival min %.1f max %.1f" $corner $early $late]
  dict set earliest_arrival $corner $early
}

# EARLY NEIGHBOUR LAUNCH
# Every data input of a unit layout is launched from one register clock pin
# of the unit. A neighbour register earlier on its tree launches sooner, so
# at each corner the minimum input delay is moved earlier by the gap between
# that pin and the earliest register clock arrival, the input paths are
# timed for hold, and the constraint is set back. The array and ywm_top
# launch their inputs otherwise.
proc input_launch { inputs } {
  set sdc_file [file tempfile sdc_name]
  close $sdc_file
  write_sdc -no_timestamp $sdc_name
  set stream [open $sdc_name r]
  set lines [split [read $stream] "\n"]
  close $stream
  file delete $sdc_name

  set pattern {^set_input_delay (\S+) -clock \[get_clocks \{([^\}]+)\}\] -min -add_delay}
  append pattern { -reference_pin \[get_pins \{([^\}]+)\}\] \[get_ports \{[^\}]+\}\]$}
  set launches {}
  set ports 0
  foreach line $lines {
    if { ![string match "set_input_delay *" $line] || ![string match "* -min *" $line] } {
      continue
    }
    if { ![regexp $pattern $line -> delay clock pin] } {
      error "pnr_corners.tcl: unexpected input delay: $line"
    }
    dict set launches [list $delay $clock $pin] 1
    incr ports
  }
  if { [dict size $launches] != 1 || $ports != [llength $inputs] } {
    error "pnr_corners.tcl: [llength $inputs] data inputs, $ports minimum input delays\
      from [dict size $launches] launches: [dict keys $launches]"
  }
  return [lindex [dict keys $launches] 0]
}

proc clock_arrival { pin clock corner } {
  sta::with_output_to_variable arrival \
    [list report_arrival -scene $corner -digits 3 $pin]
  set pattern [format {\(%s \^\) r (-?[0-9.]+):} [string map {. \\.} $clock]]
  if { ![regexp -line $pattern $arrival -> early] } {
    error "pnr_corners.tcl: no rising clock arrival at [get_full_name $pin] in corner\
      $corner:\n$arrival"
  }
  return $early
}

proc input_hold_slack { inputs corner } {
  set slacks {}
  foreach path_end [find_timing_paths -from $inputs -path_delay min -scenes $corner] {
    lappend slacks [sta::time_sta_ui [$path_end slack]]
  }
  if { [llength $slacks] == 0 } {
    error "pnr_corners.tcl: no hold path from the data inputs in corner $corner"
  }
  return [tcl::mathfunc::min {*}$slacks]
}

set inputs [all_inputs -no_clocks]
if { $::env(DESIGN_NAME) in {ywm_dot_array ywm_top} } {
  foreach corner $::env(CORNERS) {
    puts $report "$corner hold_early_launch skipped"
  }
} else {
  lassign [input_launch $inputs] delay clock launch_name
  set launch_pin [get_pins $launch_name]
  foreach corner $::env(CORNERS) {
    set reference [clock_arrival $launch_pin $clock $corner]
    set early [dict get $earliest_arrival $corner]
    set before [input_hold_slack $inputs $corner]
    set_input_delay -min [expr { $delay - ($reference - $early) }] -clock $clock \
      -reference_pin $launch_pin $inputs
    set slack [input_hold_slack $inputs $corner]
    report_checks -from $inputs -path_delay min -scenes $corner -format full_clock_expanded \
      -digits 1
    set_input_delay -min $delay -clock $clock -reference_pin $launch_pin $inputs
    set restored [input_hold_slack $inputs $corner]
    puts [format "%s input hold slack %.1f ps from %s, %.1f ps from the earliest register" \
      $corner $before $launch_name $slack]
    if { abs($restored - $before) > 0.01 } {
      error "pnr_corners.tcl: input hold slack of corner $corner is $restored after the\
        launch was set back, $before before"
    }
    puts $report [format \
      "%s hold_early_launch worst_slack %.1f reference_arrival %.1f earliest_arrival %.1f" \
      $corner $slack $reference $early]
  }
}

# POWER GRID
# check_power_grid stops with an error when a shape or an instance of the net
# is not connected to its terminals, so the error is caught and the
# violations in its error file are counted.
foreach net_name {VDD VSS} {
  set error_file $::env(REPORTS_DIR)/6_power_$net_name.rpt
  file delete $error_file
  set status pass
  if { [catch {check_power_grid -net $net_name -error_file $error_file} message] } {
    puts "power grid check of $net_name failed: $message"
    set status fail
  }
  set instances 0
  set shapes 0
  if { [file exists $error_file] } {
    set stream [open $error_file r]
    foreach line [split [read $stream] "\n"] {
      if { $line eq "violation type: Unconnected instance" } {
        incr instances
      } elseif { [string match "violation type: *" $line] } {
        incr shapes
      }
    }
    close $stream
  }
  puts $report "power_grid $net_name $status unconnected_instances $instances unconnected_shapes $shapes"
}

# POWERED MACROS
# A macro counts as powered when a via of the VDD grid lands on its VDD
# pin and a via of the VSS grid on its VSS pin.
proc grid_vias { net } {
  set vias {}
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      if { ![$sbox isVia] } {
        continue
      }
      set via [$sbox getTechVia]
      if { $via eq "NULL" } {
        set via [$sbox getBlockVia]
      }
      set box [list [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
      foreach layer [list [$via getBottomLayer] [$via getTopLayer]] {
        dict lappend vias [$layer getName] $box
      }
    }
  }
  return $vias
}

proc pin_has_via { iterm vias } {
  foreach geometry [$iterm getGeometries] {
    lassign $geometry layer rect
    set name [$layer getName]
    if { ![dict exists $vias $name] } {
      continue
    }
    foreach box [dict get $vias $name] {
      lassign $box x0 y0 x1 y1
      if { $x0 < [$rect xMax] && $x1 > [$rect xMin] && $y0 < [$rect yMax] && $y1 > [$rect yMin] } {
        return 1
      }
    }
  }
  return 0
}

set supply_vias {}
foreach net_name {VDD VSS} {
  set net [$block findNet $net_name]
  dict set supply_vias $net_name [expr { $net eq "NULL" ? {} : [grid_vias $net] }]
}
set powered 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set pins 0
  foreach net_name {VDD VSS} {
    set iterm [$inst findITerm $net_name]
    if { $iterm eq "NULL" || [$iterm getNet] eq "NULL" || [[$iterm getNet] getName] ne $net_name } {
      continue
    }
    incr pins [pin_has_via $iterm [dict get $supply_vias $net_name]]
  }
  if { $pins == 2 } {
    incr powered
  } else {
    puts "macro [$inst getName] is not connected to both VDD and VSS"
  }
}
puts $report "powered_macros $powered"

close $report
