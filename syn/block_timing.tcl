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
set unit_cells {}
set order {}
set glue_cells {}
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if { [get_property $cell is_hierarchical] || $module in $model_units } {
    if { ![dict exists $units $module] } {
      lappend order $module
    }
    dict lappend units $module [get_full_name $cell]
    dict lappend unit_cells $module $cell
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
set checks [list max $setup_corner setup min $hold_corner hold]

# Worst path of a group, maximum delays at the setup corner or minimum
# delays at the hold corner
proc worst_line { label delay corner args } {
  global failures
  set path [lindex [find_timing_paths -path_delay $delay -corner $corner {*}$args] 0]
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

# Path ends found earlier are freed by the next search, so each is read at once.
proc worst_slack_of { delay corner } {
  global failures
  set path [lindex [find_timing_paths -path_delay $delay -corner $corner] 0]
  if { $path eq "" } {
    incr failures
    return "none"
  }
  set slack [get_property $path slack]
  if { $slack < 0 } {
    incr failures
  }
  return [format "%.1f ps" $slack]
}

foreach { delay corner check } $checks {
  puts $report "[string toupper $check] AT $corner"

  # WORST PATH OF EVERY UNIT
  puts $report [format "%-24s %8s %6s  %s" "endpoints in" "slack" levels "startpoint -> endpoint"]
  foreach module [concat $order glue] {
    if { ![dict exists $by_unit $module] } {
      if { $module ne "glue" } {
        puts $report [format "%-24s no endpoints" $module]
        incr failures
      }
      continue
    }
    puts $report [worst_line $module $delay $corner -to [dict get $by_unit $module]]
  }
  puts $report ""

  # WORST PATH INTO EVERY UNIT
  if { $hierarchical } {
    puts $report [format "%-24s %8s %6s  %s" "entering" "slack" levels "startpoint -> endpoint"]
    foreach module $order {
      if { $module in $model_units } {
        puts $report [worst_line $module $delay $corner -to [dict get $by_unit $module]]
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
      puts $report [worst_line $module $delay $corner -through $inputs]
    }
    puts $report ""
  }

  # WORST PATH OF EVERY DOT STAGE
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
      puts $report [worst_line $label $delay $corner -to $pins]
    }
    puts $report ""
  }

  # WHOLE BLOCK
  puts $report "worst $check slack at $corner: [worst_slack_of $delay $corner]"
  puts $report [format "total negative %s slack at %s: %.1f ps" $check $corner \
    [total_negative_slack -corner $corner -$delay]]
  puts $report ""
}

report_checks -path_delay max -corner $setup_corner -format full_clock_expanded \
  -fields {fanout cap slew} > [file rootname $::env(TIMING_REPORT)]_worst_path.rpt

# UNIT-BOUNDARY CROSSINGS
# make pnr budgets every unit port as if a register of the neighbouring unit
# drove or captured it. A crossing leaves a unit output with logic in its
# fan-in inside the unit, or fed from an input of that unit, or a block
# input, and reaches through the glue a unit input that meets logic before a
# register, or a block output. Buffers and inverters are not logic. A unit
# that enters as a timing model brings the classes of its ports from its
# own run.
set cell_kinds {}

# An empty scope is the whole design. Tcl finds no empty string in a name,
# so it is tested first.
proc inside { scope name } {
  return [expr { $scope eq "" || [string first $scope $name] == 0 }]
}

proc cell_kind { cell } {
  global cell_kinds
  set ref [get_property $cell ref_name]
  if { ![dict exists $cell_kinds $ref] } {
    if { [get_property $cell liberty_cell] eq "NULL" } {
      error "no timing view of cell $ref"
    }
    if { [get_property $cell is_buffer] || [get_property $cell is_inverter] } {
      set kind wire
    } elseif { [llength [get_pins -of_objects $cell -filter "is_register_clock == 1"]] > 0 } {
      set kind register
    } elseif { [llength [get_pins -of_objects $cell -filter "direction == input"]] == 0 } {
      set kind constant
    } else {
      set kind logic
    }
    dict set cell_kinds $ref $kind
  }
  return [dict get $cell_kinds $ref]
}

proc meets_logic { cells scope } {
  foreach cell $cells {
    set name [get_full_name $cell]
    if { $name ne "" && [inside $scope $name] && [cell_kind $cell] eq "logic" } {
      return 1
    }
  }
  return 0
}

proc port_class { pin scope } {
  if { [get_property $pin direction] eq "input" } {
    return [expr { [meets_logic [get_fanout -from $pin -flat -only_cells] $scope] ? "logic" : "register" }]
  }
  if { [meets_logic [get_fanin -to $pin -flat -only_cells] $scope] } {
    return logic
  }
  # The timer gives the output itself as its start point when a constant
  # drives it.
  foreach start [get_fanin -to $pin -flat -startpoints_only] {
    set name [get_full_name $start]
    if { $name ne [get_full_name $pin] && ([get_property $start is_port] || ![inside $scope $name]) } {
      return input
    }
  }
  return register
}

proc bus_name { object } {
  return [regsub {\[[0-9]+\]$} [get_property $object name] ""]
}

proc data_pins { pins } {
  set data {}
  foreach pin $pins {
    if { [bus_name $pin] ni {clk_i rst_ni} } {
      lappend data $pin
    }
  }
  return $data
}

if { !$hierarchical && [info exists ::env(WRITE_MODEL)] } {
  set file [open $::env(MODEL_DIR)/$design.ports w]
  foreach port [data_pins [get_ports *]] {
    puts $file "[get_full_name $port] [port_class $port {}]"
  }
  close $file
}

if { $hierarchical } {
  set model_classes {}
  foreach module $model_units {
    set file [open $::env(MODEL_DIR)/$module.ports]
    while { [gets $file line] >= 0 } {
      if { [llength $line] != 2 } {
        error "$module.ports: unparsed line: $line"
      }
      dict set model_classes $module {*}$line
    }
    close $file
  }

  proc unit_port_class { pin } {
    global unit_of model_classes
    set instance [get_full_name [get_cells -of_objects $pin]]
    set module [dict get $unit_of $instance]
    if { [dict exists $model_classes $module] } {
      return [dict get $model_classes $module [get_property $pin name]]
    }
    return [port_class $pin $instance/]
  }

  # Unit inputs and block outputs on the glue nets from one source net,
  # through glue cells other than registers
  proc receivers { nets } {
    global unit_of
    set found {}
    set seen {}
    while { [llength $nets] > 0 } {
      set nets [lassign $nets net]
      if { [dict exists $seen [get_full_name $net]] } {
        continue
      }
      dict set seen [get_full_name $net] 1
      foreach port [get_ports -quiet -of_objects $net -filter "direction == output"] {
        lappend found block $port
      }
      foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        set cell [get_cells -of_objects $load]
        if { [dict exists $unit_of [get_full_name $cell]] } {
          lappend found unit $load
        } elseif { [cell_kind $cell] in {wire logic} } {
          lappend nets {*}[get_nets -of_objects [get_pins -of_objects $cell -filter "direction == output"]]
        }
      }
    }
    return $found
  }

  # One crossing per source port and receiving unit or block output, with
  # the source bits, the ports it enters and the endpoints behind them
  set sources {}
  dict for {module cells} $unit_cells {
    foreach pin [data_pins [get_pins -of_objects $cells -filter "direction == output"]] {
      if { [unit_port_class $pin] ne "register" } {
        lappend sources $module $pin [get_nets -of_objects $pin]
      }
    }
  }
  foreach port [data_pins [get_ports * -filter "direction == input"]] {
    lappend sources block $port [get_nets [get_full_name $port]]
  }

  set bits {}
  set ends {}
  set ports {}
  foreach {module pin net} $sources {
    foreach {kind receiver} [receivers $net] {
      if { $kind eq "block" } {
        set target block
        set reached [list $receiver]
      } else {
        if { [unit_port_class $receiver] ne "logic" } {
          continue
        }
        set instance [get_full_name [get_cells -of_objects $receiver]]
        set target [dict get $unit_of $instance]
        set reached [list $receiver]
        if { $target ni $model_units } {
          set reached {}
          foreach end [get_fanout -from $receiver -flat -endpoints_only] {
            if { [inside $instance/ [get_full_name $end]] } {
              lappend reached $end
            }
          }
        }
      }
      set key [list $module [bus_name $pin] $target]
      dict lappend bits $key $pin
      dict lappend ends $key {*}$reached
      dict lappend ports $key [bus_name $receiver]
    }
  }

  # Each crossing is timed from the start points behind its source bits,
  # through those bits, to the endpoints that it reaches.
  foreach { delay corner check } $checks {
    puts $report "UNIT-BOUNDARY CROSSINGS, [string toupper $check] AT $corner"
    puts $report [format "%-8s %-20s %-8s %-24s %5s %8s  %s" from port to ports bits slack \
      "startpoint -> endpoint"]
    foreach key [lsort [dict keys $bits]] {
      lassign $key from port to
      set through [lsort -unique [dict get $bits $key]]
      set path [lindex [find_timing_paths -path_delay $delay -corner $corner \
        -from [get_fanin -to $through -flat -startpoints_only] -through $through \
        -to [lsort -unique [dict get $ends $key]]] 0]
      set line [format "%-8s %-20s %-8s %-24s %5d" [string map {ywm_ ""} $from] $port \
        [string map {ywm_ ""} $to] [join [lsort -unique [dict get $ports $key]] ,] [llength $through]]
      if { $path eq "" } {
        incr failures
        puts $report [format "%s %8s  - -> -" $line none]
        continue
      }
      set slack [get_property $path slack]
      if { $slack < 0 } {
        incr failures
      }
      puts $report [format "%s %8.1f  %s -> %s" $line $slack \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    }
    puts $report "crossings: [dict size $bits]"
    puts $report ""
  }
}

# REGISTERS OF ONE UNIT
# The instance names of one unit's registers, for the breakdown of its cells
if { $hierarchical && [info exists ::env(REGISTER_UNIT)] } {
  set module $::env(REGISTER_UNIT)
  if { ![dict exists $units $module] || $module in $model_units } {
    error "no netlist instance of $module for its register list"
  }
  set instance [lindex [dict get $units $module] 0]
  set file [open $::env(REGISTER_LIST) w]
  puts $file "cells [llength [get_cells $instance/*]]"
  foreach cell [all_registers -cells] {
    if { [inside $instance/ [get_full_name $cell]] } {
      puts $file [string range [get_full_name $cell] [string length $instance/] end]
    }
  }
  close $file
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

# A unit or crossing without a constrained path, or a negative setup or hold
# slack, fails the target.
if { $failures > 0 } {
  puts $report "failing checks: $failures"
}
puts $report ""
close $report
if { $failures > 0 } {
  exit 1
}
