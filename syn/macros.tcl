# MACRO COLUMN
# The SRAM macros are stacked in one column at the left edge of the core, in
# name order so that the tiles of a bank sit together. Their pins are all on
# the bottom edge, so each macro keeps a channel below it for the pin escape.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set channel [expr {30 * $dbu}]

# The pins are 0.26 um squares on a pitch that does not follow the Metal2
# tracks, so each macro is set 0.35 um above a Metal3 track (0.48 um pitch)
# to run a horizontal track through every pin. Off the grid the router
# reports pins it cannot reach.
set track_pitch [expr {round(0.48 * $dbu)}]
set track_offset [expr {round(0.35 * $dbu)}]

proc snap_up {value pitch offset} {
  expr {(($value - $offset + $pitch - 1) / $pitch) * $pitch + $offset}
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

set x [expr {[$core xMin] + 10 * $dbu}]
set y [expr {[$core yMin] + $channel}]
foreach entry [lsort -index 0 $macros] {
  lassign $entry name inst
  set y [snap_up $y $track_pitch $track_offset]
  place_macro -macro_name $name -location [list [expr {double($x) / $dbu}] \
    [expr {double($y) / $dbu}]] -orientation R0
  set y [expr {$y + [[$inst getMaster] getHeight] + $channel}]
}
