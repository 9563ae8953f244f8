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

set_input_delay -max $port_delay -clock $clock_name $data_inputs
set_input_delay -min 20 -clock $clock_name $data_inputs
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
