source [file join [file dirname [info script]] input_launch.tcl]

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
  lassign [register_clock_arrival $corner] early late
  puts $report [format "%s register_clock_arrival min %.1f max %.1f" $corner $early $late]
  dict set earliest_arrival $corner $early
}

# EARLY NEIGHBOUR LAUNCH
# Every data input of a unit layout is launched from one register clock pin
# of the unit. A neighbour register earlier on its tree launches sooner, so
# at each corner the minimum input delay is moved earlier by the gap between
# that pin and the earliest register clock arrival, the input paths are
# timed for hold, and the constraint is set back. The move starts from the
# delay of the placed layout (3_place.sdc), because the CTS stage has
# already lowered the delay that the later stages keep. The array and
# ywm_top launch their inputs otherwise.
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
  lassign [input_launch $inputs $::env(RESULTS_DIR)/3_place.sdc] placed_delay placed_clock \
    placed_name
  if { $placed_clock ne $clock || $placed_name ne $launch_name } {
    error "pnr_corners.tcl: inputs launched by $clock at $launch_name, by $placed_clock at\
      $placed_name after placement"
  }
  puts [format "minimum input delay %.4f ps from %s, %.4f ps after placement" $delay \
    $launch_name $placed_delay]
  set launch_pin [get_pins $launch_name]
  foreach corner $::env(CORNERS) {
    set reference [clock_arrival $launch_pin $clock $corner]
    set early [dict get $earliest_arrival $corner]
    set before [input_hold_slack $inputs $corner]
    set_input_delay -min [expr { $placed_delay - ($reference - $early) }] -clock $clock \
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
