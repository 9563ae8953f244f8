set clock_name core_clock
set clock_port clk_i
set clock_period 3125

create_clock -name $clock_name -period $clock_period [get_ports $clock_port]

# PORT DELAYS
# The ports of ywm_top meet the logic of the compute tile and get a fifth of
# the period. Every port of a unit synthesized alone is launched or captured
# by a register of a neighbouring unit, so its budget is a clock-to-Q and a
# short wire.
set top [expr { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "ywm_top" }]
if { $top } {
  set port_delay 625
} else {
  set port_delay 150
}
set data_inputs [all_inputs -no_clocks]

# NEIGHBOUR LAUNCH
# A layout build propagates its own clock tree, and the register of the
# neighbouring unit that drives an input port sits behind a tree like it.
# Every input of a unit layout is therefore launched from the clock pin of
# one register of the unit itself, so that the launch follows the insertion
# delay of each corner, and the port delay adds only clock-to-Q and wire.
# A fixed latency would hold at one corner only, because ASAP7 is about twice
# as fast at BC as at WC.
set layout [expr { [info exists ::env(FLOW_VARIANT)] && $::env(FLOW_VARIANT) eq "pnr" }]
set array [expr { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "ywm_dot_array" }]
if { $layout && !$top && !$array } {
  set register_clocks {}
  foreach pin [all_registers -clock_pins] {
    lappend register_clocks [get_full_name $pin]
  }
  if { [llength $register_clocks] == 0 } {
    error "constraint.sdc: no register clock pin for the input launch"
  }
  set launch_pin [get_pins [lindex [lsort $register_clocks] 0]]
  set_input_delay -max $port_delay -clock $clock_name -reference_pin $launch_pin $data_inputs
  set_input_delay -min 20 -clock $clock_name -reference_pin $launch_pin $data_inputs
} elseif { $layout && $array } {
  # ARRAY INPUTS
  # The neighbour of the array sits behind a tree as deep as the array's
  # own tree and a dot unit's. Its launch is therefore taken at a unit's
  # clock pin, plus the unit's earliest register clock arrival at the fast
  # corner for hold and its latest at the slow corner for setup, as the
  # report of the unit layout gives them. One input delay serves both
  # corners, so WC hold sees the BC launch, earlier by the gap between the
  # corners' earliest arrivals, and BC setup the WC launch. Both err on the
  # safe side.
  set units [get_cells -hierarchical -filter "ref_name == ywm_dot_unit"]
  if { [llength $units] == 0 } {
    error "constraint.sdc: no ywm_dot_unit instance for the array input reference"
  }
  set unit_clock [get_pins "[get_full_name [lindex $units 0]]/clk_i"]
  set arrivals {}
  set stream [open $::env(DOT_UNIT_CORNERS) r]
  foreach line [split [read $stream] "\n"] {
    if { [regexp {^(\S+) register_clock_arrival min (\S+) max (\S+)$} $line -> corner early late] } {
      dict set arrivals $corner [list $early $late]
    }
  }
  close $stream
  if { ![dict exists $arrivals BC] || ![dict exists $arrivals WC] } {
    error "constraint.sdc: no register clock arrivals of the dot unit in $::env(DOT_UNIT_CORNERS)"
  }
  set unit_early [lindex [dict get $arrivals BC] 0]
  set unit_late [lindex [dict get $arrivals WC] 1]
  set_input_delay -max [expr { $port_delay + $unit_late }] -clock $clock_name \
    -reference_pin $unit_clock $data_inputs
  set_input_delay -min [expr { 20 + $unit_early }] -clock $clock_name \
    -reference_pin $unit_clock $data_inputs
} else {
  set_input_delay -max $port_delay -clock $clock_name $data_inputs
  set_input_delay -min 20 -clock $clock_name $data_inputs
}

set_output_delay -max $port_delay -clock $clock_name [all_outputs]
set_output_delay -min 0 -clock $clock_name [all_outputs]

# RESET
# The reset of ywm_top is asserted asynchronously and released through the
# block's own synchronizer, so only the synchronizer's output is timed. A
# unit's reset comes from that synchronizer and keeps its port delays, so
# its recovery and removal checks stand.
if { $top } {
  set_false_path -from [get_ports rst_ni]
}
