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
    [list report_clock_latency -include_internal_latency -scenes $corner -digits 1]
  if { ![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $latency -> early late] } {
    error "pnr_corners.tcl: no clock latency of corner $corner in:\n$latency"
  }
  puts $report "$corner register_clock_arrival min $early max $late"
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
