source [file join [file dirname [info script]] input_launch.tcl]

# EARLY NEIGHBOUR LAUNCH
# The inputs launch from one register clock pin of the unit, and a
# neighbour register that sits earlier on its tree launches sooner. Now
# that the tree is built, the minimum input delay is lowered by the largest
# gap over the corners between that pin and the earliest register clock
# arrival, so that hold repair here and in global route, and the final
# timing, see the earliest launch. The reference pin stays, because the
# timer keeps one reference pin for the minimum and the maximum delay of a
# port, and the maximum must not move.
set inputs [all_inputs -no_clocks]
lassign [input_launch $inputs] delay clock launch_name
set launch_pin [get_pins $launch_name]
set gap 0.0
foreach corner $::env(CORNERS) {
  set reference [clock_arrival $launch_pin $clock $corner]
  set early [lindex [register_clock_arrival $corner] 0]
  puts [format "%s clock arrival %.1f ps at %s, %.1f ps at the earliest register" \
    $corner $reference $launch_name $early]
  set gap [expr { max($gap, $reference - $early) }]
}
set early_delay [format %.4f [expr { $delay - $gap }]]
set_input_delay -min $early_delay -clock $clock -reference_pin $launch_pin $inputs

lassign [input_launch $inputs] new_delay new_clock new_name
if { $new_delay != $early_delay || $new_clock ne $clock || $new_name ne $launch_name } {
  error "cts_input_launch.tcl: minimum input delay $new_delay from $new_name after the move,\
    $early_delay from $launch_name expected"
}
puts [format "minimum input delay %.4f ps from %s, was %.4f ps" $early_delay $launch_name $delay]

# HOLD REPAIR
# cts.tcl repairs before its POST hook, so its repair is skipped
# (SKIP_CTS_REPAIR_TIMING) and run here with the same helper and
# legalization on the lowered delay.
repair_timing_helper
if { [catch { detailed_placement } message] } {
  error "cts_input_launch.tcl: detailed placement failed after the repair: $message"
}
check_placement -verbose
report_metrics 4 "cts final"
