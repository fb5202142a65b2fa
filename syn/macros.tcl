# MACRO COLUMN
# The SRAM macros are stacked in one column at the left edge of the core, in
# name order so that the tiles of a bank sit together. Their pins are all on
# the bottom edge, so each macro keeps a channel below it for the pin escape.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set channel 30.0

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

set x [expr {double([$core xMin]) / $dbu + 10.0}]
set y [expr {double([$core yMin]) / $dbu + $channel}]
foreach entry [lsort -index 0 $macros] {
  lassign $entry name inst
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set y [expr {$y + double([[$inst getMaster] getHeight]) / $dbu + $channel}]
}
