source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set report [open $::env(STAGE_REPORT) w]
set failures 0

proc stage_endpoints { pattern } {
  set selected {}
  foreach register [all_registers -cells] {
    if { [regexp $pattern [get_full_name $register]] } {
      lappend selected $register
    }
  }
  return $selected
}

# Each stage ends at the registers named after it.
set stages {
  {stage1_products_max_tree {s1_[a-z_]+_q}}
  {stage2_c_emax_shifts {s2_[a-z_]+_q}}
  {stage3_align_compress {s3_[a-z_]+_q}}
  {stage4_add_magnitude {s4_[a-z_]+_q}}
  {stage5_normalize {s5_[a-z_]+_q}}
  {stage6_round_pack {u_unit[.\\]*d_o|^d_o}}
}

foreach corner $::env(CORNERS) {
  set_cmd_units -time ps
  foreach stage $stages {
    lassign $stage name pattern
    set endpoints [stage_endpoints $pattern]
    if { [llength $endpoints] == 0 } {
      puts $report "stage $name corner $corner: no endpoints matched"
      incr failures
      continue
    }
    set path [lindex [find_timing_paths -path_delay max -to $endpoints -corner $corner] 0]
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $report [format "stage %-26s corner %s endpoints %6d slack %8.1f ps" \
      $name $corner [llength $endpoints] $slack]
    puts $report "  from $start"
    puts $report "  to   $end"
    if { $slack < 0 } {
      incr failures
    }
  }
  set path [lindex [find_timing_paths -path_delay max -corner $corner] 0]
  set worst [get_property $path slack]
  puts $report [format "worst setup slack corner %s: %.1f ps, endpoint %s" $corner $worst \
    [get_full_name [get_property $path endpoint]]]
  if { $worst < 0 } {
    incr failures
  }
}

report_checks -path_delay max -group_path_count 1 -format full_clock_expanded > \
  [file rootname $::env(STAGE_REPORT)]_worst_path.rpt
close $report

# A stage without endpoints or with negative slack fails the target.
if { $failures > 0 } {
  puts "stage timing: $failures failing checks"
  exit 1
}
