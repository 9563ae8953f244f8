# UNIT GRID
# The units are placed in the core centre on their own grid with 80 um
# channels. A large macro halo would keep the same spacing, but it also
# keeps every buffer out of the channels that the broadcast wires use.
set channel 80.0

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]

set units {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] eq "ywm_dot_unit" } {
    lappend units $inst
  }
}
if { [llength $units] == 0 } {
  error "no ywm_dot_unit instance to place"
}

set rows 0
set cols 0
foreach inst $units {
  regexp {g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} [$inst getName] match row col
  set rows [expr { max($rows, $row + 1) }]
  set cols [expr { max($cols, $col + 1) }]
}

set master [[lindex $units 0] getMaster]
set width [expr { double([$master getWidth]) / $dbu }]
set height [expr { double([$master getHeight]) / $dbu }]
set left [expr { (double([$core xMin] + [$core xMax]) / $dbu - $cols * $width - ($cols - 1) * $channel) / 2 }]
set bottom [expr { (double([$core yMin] + [$core yMax]) / $dbu - $rows * $height - ($rows - 1) * $channel) / 2 }]

foreach inst $units {
  regexp {g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} [$inst getName] match row col
  set x [expr { $left + $col * ($width + $channel) }]
  set y [expr { $bottom + $row * ($height + $channel) }]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
