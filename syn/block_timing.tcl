set design $::env(DESIGN_NAME)
set corners $::env(CORNERS)
set setup_corner [lindex $corners 0]
set hold_corner [lindex $corners end]
set model_units {}
if { [info exists ::env(MODEL_UNITS)] } {
  set model_units $::env(MODEL_UNITS)
}

# LIBRARIES AND NETLIST
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  foreach module $model_units {
    read_liberty -corner $corner $::env(MODEL_DIR)/${module}_$corner.lib
  }
}
read_verilog $::env(BLOCK_NETLIST)
link_design $design
read_sdc $::env(SDC_FILE)
set_cmd_units -time ps

# Resets stay unbuffered until placement, so only data pins are timed here.
# The synchronized reset of the top level fans out to every unit unbuffered,
# so paths through the units' reset pins are left out as well.
set sta_recovery_removal_checks_enabled 0
set reset_pins [get_pins -quiet */rst_ni]
if { [llength $reset_pins] > 0 } {
  set_false_path -through $reset_pins
}

# UNITS
# A unit is a hierarchical instance of the top level or an instance of a
# unit model. Other leaf cells of the top level form the glue, and a unit
# synthesized alone is its own single unit.
set units {}
set order {}
set glue_cells {}
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if { [get_property $cell is_hierarchical] || $module in $model_units } {
    if { ![dict exists $units $module] } {
      lappend order $module
    }
    dict lappend units $module [get_full_name $cell]
  } else {
    lappend glue_cells $cell
  }
}
set hierarchical [expr { [dict size $units] > 0 }]
if { !$hierarchical } {
  dict set units $design {}
  set order [list $design]
}

proc is_macro { cell } {
  return [string match fake* [get_property $cell ref_name]]
}

proc data_inputs { cells } {
  set pins {}
  foreach pin [get_pins -of_objects $cells -filter "direction == input"] {
    if { ![get_property $pin is_clock] && ![regexp {/rst_ni$} [get_full_name $pin]] } {
      lappend pins $pin
    }
  }
  return $pins
}

# ENDPOINTS
# Register data pins and macro input pins are sorted by the top-level
# instance that holds them, and the dot unit's by pipeline stage.
set endpoints [all_registers -data_pins]
lappend endpoints {*}[data_inputs [get_cells -hierarchical -filter "ref_name =~ fake*" *]]

set unit_of {}
dict for {module instances} $units {
  foreach instance $instances {
    dict set unit_of $instance $module
  }
}

set by_unit {}
set by_stage {}
foreach pin $endpoints {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if { $hierarchical } {
    set instance [string range $name 0 [expr { $slash - 1 }]]
    if { ![dict exists $unit_of $instance] } {
      dict lappend by_unit glue $pin
      continue
    }
    set module [dict get $unit_of $instance]
    set leaf [string range $name [expr { $slash + 1 }] end]
  } else {
    set module $design
    set leaf $name
  }
  dict lappend by_unit $module $pin
  if { $module eq "ywm_dot_unit" && $module ni $model_units } {
    if { [regexp {^s([0-9]+)_} $leaf -> stage] } {
      dict lappend by_stage $stage $pin
    } elseif { [regexp {^d_o} $leaf] } {
      dict lappend by_stage out $pin
    } else {
      dict lappend by_stage other $pin
    }
  }
}

# A model's setup checks sit on its own input pins.
foreach module $model_units {
  if { [dict exists $units $module] } {
    dict set by_unit $module [data_inputs [get_cells [dict get $units $module]]]
  }
}

# PATH SUMMARY
proc path_levels { path } {
  set levels 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] eq "output" && ![get_property $pin is_port] } {
      incr levels
    }
  }
  # The launching register's clock-to-Q arc is not a logic level.
  if { ![get_property [get_property $path startpoint] is_port] } {
    incr levels -1
  }
  return $levels
}

set failures 0

proc worst_line { label args } {
  global setup_corner failures
  set path [lindex [find_timing_paths -path_delay max -corner $setup_corner {*}$args] 0]
  if { $path eq "" } {
    incr failures
    return [format "%-24s no constrained path" $label]
  }
  set slack [get_property $path slack]
  if { $slack < 0 } {
    incr failures
  }
  return [format "%-24s %8.1f %6d  %s\n%42s-> %s" $label $slack [path_levels $path] \
    [get_full_name [get_property $path startpoint]] "" [get_full_name [get_property $path endpoint]]]
}

set report [open $::env(TIMING_REPORT) w]
set period [get_property [lindex [all_clocks] 0] period]
if { [info exists ::env(WRITE_MODEL)] } {
  set scope "timed alone, with the port budgets of a unit"
} else {
  set scope "timed whole"
}
puts $report [format "%s %s, clock period %.0f ps, setup at %s, hold at %s" $design $scope \
  $period $setup_corner $hold_corner]
puts $report ""

# CELLS
puts $report [format "%-16s %9s %12s %7s %11s" unit instances "cells each" macros "cells"]
set total_cells 0
set total_macros 0
foreach module $order {
  set instances [dict get $units $module]
  set count [expr { max(1, [llength $instances]) }]
  set macros 0
  if { $module in $model_units } {
    set file [open $::env(MODEL_DIR)/$module.cells]
    set each [string trim [read $file]]
    close $file
  } else {
    if { $hierarchical } {
      set cells [get_cells [lindex $instances 0]/*]
    } else {
      set cells [get_cells *]
    }
    foreach cell $cells {
      if { [is_macro $cell] } {
        incr macros
      }
    }
    set each [expr { [llength $cells] - $macros }]
  }
  incr total_cells [expr { $each * $count }]
  incr total_macros [expr { $macros * $count }]
  puts $report [format "%-16s %9d %12d %7d %11d" $module $count $each $macros \
    [expr { $each * $count }]]
}
if { $hierarchical } {
  set count [llength $glue_cells]
  incr total_cells $count
  puts $report [format "%-16s %9d %12d %7d %11d" glue 1 $count 0 $count]
}
puts $report [format "%-16s %9s %12s %7d %11d" total "" "" $total_macros $total_cells]
puts $report ""

# WORST SETUP PATH OF EVERY UNIT
puts $report [format "%-24s %8s %6s  %s" "endpoints in" "slack" levels "startpoint -> endpoint"]
foreach module [concat $order glue] {
  if { ![dict exists $by_unit $module] } {
    if { $module ne "glue" } {
      puts $report [format "%-24s no endpoints" $module]
      incr failures
    }
    continue
  }
  puts $report [worst_line $module -to [dict get $by_unit $module]]
}
puts $report ""

# WORST SETUP PATH INTO EVERY UNIT
if { $hierarchical } {
  puts $report [format "%-24s %8s %6s  %s" "entering" "slack" levels "startpoint -> endpoint"]
  foreach module $order {
    if { $module in $model_units } {
      puts $report [worst_line $module -to [dict get $by_unit $module]]
      continue
    }
    set inputs {}
    foreach instance [dict get $units $module] {
      foreach pin [get_pins $instance/* -filter "direction == input"] {
        if { ![regexp {/(clk_i|rst_ni)$} [get_full_name $pin]] } {
          lappend inputs $pin
        }
      }
    }
    puts $report [worst_line $module -through $inputs]
  }
  puts $report ""
}

# WORST SETUP PATH OF EVERY DOT STAGE
if { [dict size $by_stage] > 0 } {
  puts $report [format "%-24s %8s %6s  %s" "dot stage ending in" "slack" levels \
    "startpoint -> endpoint"]
  foreach stage [lsort -dictionary [dict keys $by_stage]] {
    set pins [dict get $by_stage $stage]
    switch $stage {
      out { set label "d_o ([llength $pins])" }
      other { set label "other ([llength $pins])" }
      default { set label "s${stage}_* ([llength $pins])" }
    }
    puts $report [worst_line $label -to $pins]
  }
  puts $report ""
}

# WHOLE BLOCK
# Path ends found earlier are freed by the next search, so each is read at once.
proc worst_slack_of { delay corner } {
  set path [lindex [find_timing_paths -path_delay $delay -corner $corner] 0]
  if { $path eq "" } {
    return "none"
  }
  return [format "%.1f ps" [get_property $path slack]]
}

puts $report "worst setup slack at $setup_corner: [worst_slack_of max $setup_corner]"
puts $report "worst hold slack at $hold_corner: [worst_slack_of min $hold_corner]"
puts $report [format "total negative setup slack at %s: %.1f ps" $setup_corner \
  [total_negative_slack -corner $setup_corner -max]]

report_checks -path_delay max -corner $setup_corner -format full_clock_expanded \
  -fields {fanout cap slew} > [file rootname $::env(TIMING_REPORT)]_worst_path.rpt

# UNIT-BOUNDARY PATHS
# Each unregistered crossing found in the netlists is given by the worst
# slack over the leaf pins that it drives in the receiving unit, with the
# arrival there and the rest of the period after the required time, which
# is the receiving unit's logic and setup. Both come from the one timing
# update, because a path search per crossing would search the whole block
# again.
if { $hierarchical && [info exists ::env(BOUNDARY_PINS)] } {
  sta::find_requireds
  set worst {}
  set file [open $::env(BOUNDARY_PINS)]
  while { [gets $file line] >= 0 } {
    set fields [split $line "\t"]
    if { [llength $fields] != 3 } {
      error "$::env(BOUNDARY_PINS): unparsed line: $line"
    }
    lassign $fields number kind name
    if { $kind eq "port" } {
      set loads [list [sta::find_pin $name]]
      if { $loads eq "NULL" } {
        error "$::env(BOUNDARY_PINS): no port $name"
      }
    } else {
      set pin [get_pins -quiet $name]
      if { [llength $pin] != 1 } {
        error "$::env(BOUNDARY_PINS): no pin $name"
      }
      set receiver "[string range $name 0 [string last / $name]]"
      set loads {}
      foreach load [sta::net_load_pins [get_nets -of_objects $pin]] {
        if { [string first $receiver [get_full_name $load]] == 0 } {
          lappend loads $load
        }
      }
    }
    foreach load $loads {
      set path [sta::vertex_worst_slack_path [lindex [sta::Pin_vertices $load] 0] max]
      if { $path eq "NULL" } {
        continue
      }
      set slack [expr { [sta::Path_slack $path] * 1e12 }]
      if { ![dict exists $worst $number] || $slack < [lindex [dict get $worst $number] 0] } {
        # The pins run back to the clock source, so the start is an input
        # port or the last pin before the clock network. The timer crashes
        # on is_clock of a port, so ports are caught first.
        set start {}
        foreach point [lrange [sta::Path_pins $path] 1 end] {
          if { ![get_property $point is_port] && [get_property $point is_clock] } {
            break
          }
          set start [get_full_name $point]
          if { [get_property $point is_port] } {
            break
          }
        }
        dict set worst $number [list $slack [expr { [sta::Path_arrival $path] * 1e12 }] \
          [expr { $period - [sta::Path_required $path] * 1e12 }] $start [get_full_name $load]]
      }
    }
    dict set numbers $number 1
  }
  close $file

  set delays [open $::env(BOUNDARY_DELAYS) w]
  foreach number [lsort -integer [dict keys $numbers]] {
    if { ![dict exists $worst $number] } {
      puts $delays "$number\tnone"
      continue
    }
    lassign [dict get $worst $number] slack arrival rest start load
    puts $delays [format "%d\t%.1f\t%.1f\t%.1f\t%s\t%s" $number $slack $arrival $rest $start $load]
  }
  close $delays
}

# UNIT MODEL
if { [info exists ::env(WRITE_MODEL)] } {
  foreach corner $corners {
    write_timing_model -scene $corner -library_name ${design}_$corner \
      $::env(MODEL_DIR)/${design}_$corner.lib
  }
  set file [open $::env(MODEL_DIR)/$design.cells w]
  puts $file $total_cells
  close $file
}

# A unit without constrained endpoints or a negative setup slack fails the target.
if { $failures > 0 } {
  puts $report "failing checks: $failures"
}
puts $report ""
close $report
if { $failures > 0 } {
  exit 1
}
