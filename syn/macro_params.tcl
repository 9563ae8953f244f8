# A dot unit of the array layout is a macro, whose Liberty cell has no
# parameters, so the ones that the frontend leaves on the black-box
# instances are removed. Only the unit as laid out (EnSparse and EnFp4 set)
# may be dropped in this way, and any other value stops the run.
set units [tee -q -s result.string dump t:ywm_dot_unit]
set names {}
foreach {line name value} [regexp -all -inline -line {^\s*parameter \\(\S+) (\S+)$} $units] {
  if { $name in {EnSparse EnFp4} && ![regexp {^(1'1|1)$} $value] } {
    error "ywm_dot_unit is laid out with $name set, not $value"
  }
  lappend names $name
}
if { [llength $names] == 0 } {
  error "no ywm_dot_unit instance with parameters"
}
foreach name [lsort -unique $names] {
  setparam -unset $name t:ywm_dot_unit
}
