# MINIMUM INPUT DELAY
# The one minimum input delay of a unit layout, as a list of delay, clock
# and reference pin, read from the SDC file given or from the constraints
# in the timer.
proc input_launch { inputs { sdc_name "" } } {
  if { $sdc_name eq "" } {
    set sdc_file [file tempfile sdc_name]
    close $sdc_file
    write_sdc -no_timestamp $sdc_name
    set stream [open $sdc_name r]
    set lines [split [read $stream] "\n"]
    close $stream
    file delete $sdc_name
  } else {
    set stream [open $sdc_name r]
    set lines [split [read $stream] "\n"]
    close $stream
  }

  set pattern {^set_input_delay (\S+) -clock \[get_clocks \{([^\}]+)\}\] -min -add_delay}
  append pattern { -reference_pin \[get_pins \{([^\}]+)\}\] \[get_ports \{[^\}]+\}\]$}
  set launches {}
  set ports 0
  foreach line $lines {
    if { ![string match "set_input_delay *" $line] || ![string match "* -min *" $line] } {
      continue
    }
    if { ![regexp $pattern $line -> delay clock pin] } {
      error "input_launch.tcl: unexpected input delay: $line"
    }
    dict set launches [list $delay $clock $pin] 1
    incr ports
  }
  if { [dict size $launches] != 1 || $ports != [llength $inputs] } {
    error "input_launch.tcl: [llength $inputs] data inputs, $ports minimum input delays\
      from [dict size $launches] launches: [dict keys $launches]"
  }
  return [lindex [dict keys $launches] 0]
}

# CLOCK ARRIVALS
proc clock_arrival { pin clock corner } {
  sta::with_output_to_variable arrival \
    [list report_arrival -scene $corner -digits 3 $pin]
  set pattern [format {\(%s \^\) r (-?[0-9.]+):} [string map {. \\.} $clock]]
  if { ![regexp -line $pattern $arrival -> early] } {
    error "input_launch.tcl: no rising clock arrival at [get_full_name $pin] in corner\
      $corner:\n$arrival"
  }
  return $early
}

# Earliest and latest clock arrival at a register of the layout
proc register_clock_arrival { corner } {
  # The body runs inside the proc, so the corner is substituted here.
  sta::with_output_to_variable latency \
    [list report_clock_latency -include_internal_latency -scenes $corner -digits 3]
  if { ![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $latency -> early late] } {
    error "input_launch.tcl: no clock latency of corner $corner in:\n$latency"
  }
  return [list $early $late]
}
