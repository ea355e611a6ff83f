# Capture macros in two columns of four with their pins facing a shared channel
#
# Every pin of fakeram7_256x256 is on its west edge, so the left column is mirrored
# (MY) and the standard cells, with the repair buffers, sit in the channel between.
# The y steps are multiples of 2.16 um, so the macro pins stay on the M4 tracks and
# the macros on the row grid.
set column_x {2.16 80.352}
set column_orient {MY R0}
set row_y {2.16 90.72 179.28 267.84}

set block [ord::get_db_block]
set placed 0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] ne "fakeram7_256x256" } {
    continue
  }
  if { ![regexp {g_macro\\?\[([0-9]+)\\?\]} [$inst getName] -> index] } {
    error "capture macro [$inst getName] has no index"
  }
  set column [expr { $index / 4 }]
  set row [expr { $index % 4 }]
  place_macro -macro_name [$inst getName] \
    -location [list [lindex $column_x $column] [lindex $row_y $row]] \
    -orientation [lindex $column_orient $column] -exact
  incr placed
}
if { $placed != 8 } {
  error "placed $placed capture macros, expected 8"
}
