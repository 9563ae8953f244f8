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

# NEIGHBOUR CLOCK LATENCY
# A layout build propagates its own clock tree, while the register of the
# neighbouring unit that drives an input port sits on the same tree outside
# the layout. Its launch is therefore moved by a latency of about the middle
# of a unit's own insertion delay (178 ps to 343 ps in the dot unit at the
# slow corner). Timed against an ideal launch, the hold repair of the dot
# unit ran out of buffers with 1,216 input paths short by up to 248 ps.
# Outputs keep an ideal capture, because each crossing's hold is checked at
# the input of the unit that receives it.
set layout [expr { [info exists ::env(FLOW_VARIANT)] && $::env(FLOW_VARIANT) eq "pnr" }]
if { $layout && !$top } {
  set input_latency 250
} else {
  set input_latency 0
}

set_input_delay -max [expr { $port_delay + $input_latency }] -clock $clock_name $data_inputs
set_input_delay -min [expr { 20 + $input_latency }] -clock $clock_name $data_inputs

# ARRAY INPUTS
# In the dot array layout the neighbour that drives an input sits behind the
# array's own clock tree as well as a unit's. Its launch is therefore taken
# from the clock at a unit's clock pin, plus the same latency as above. Against
# the clock source, the hold repair of the array met 15,077 endpoints short by
# up to 435 ps at the unit pins and ran out of buffers.
set array [expr { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "ywm_dot_array" }]
if { $layout && $array } {
  set units [get_cells -hierarchical -filter "ref_name == ywm_dot_unit"]
  if { [llength $units] == 0 } {
    error "constraint.sdc: no ywm_dot_unit instance for the array input reference"
  }
  set unit_clock [get_pins "[get_full_name [lindex $units 0]]/clk_i"]
  set_input_delay -max [expr { $port_delay + $input_latency }] -clock $clock_name \
    -reference_pin $unit_clock $data_inputs
  set_input_delay -min [expr { 20 + $input_latency }] -clock $clock_name \
    -reference_pin $unit_clock $data_inputs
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
