# MACRO ROWS
# The SRAM macros have all their pins on one long edge and cover Metal1 to
# Metal3, so a net can cross a row only above it or beside it. They are
# placed in rows of up to two tiles, in name order so that the two tiles of a
# bank share a row. Rows alternate between mirrored (pins up) and upright
# (pins down), so every pin edge faces a logic band, and the backs of the rows
# between two bands sit close together.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set edge_gap [expr {10 * $dbu}]
set back_gap [expr {10 * $dbu}]
set halo [expr {20 * $dbu}]  ;# the least band is three halos tall

# The pins are 0.26 um squares on a pitch that does not follow the Metal2
# tracks, so each macro is set to run a Metal3 track (0.48 um pitch) through
# the middle of its pin row. Off the grid the router reports pins it cannot
# reach. The second tile of a row keeps the x offset of the first on both the
# Metal2 and Metal3 pitches (3.36 um).
set track_pitch [expr {round(0.48 * $dbu)}]
set pin_middle [expr {round(0.13 * $dbu)}]
set column_pitch [expr {round(3.36 * $dbu)}]

# No x offset puts every Metal2 pin of the 64x64 tile on a Metal2 track
# (0.42 um pitch). A tile origin at 0.25 um past a track puts a track through
# 225 of its 342 signal pins, the most of any offset on the 5 nm grid (the
# earlier origin, 0.18 um past a track, gave 214).
set m2_pitch [expr {round(0.42 * $dbu)}]
set m2_offset [expr {round(0.25 * $dbu)}]

proc snap_up {value pitch offset} {
  set offset [expr {(($offset % $pitch) + $pitch) % $pitch}]
  expr {(($value - $offset + $pitch - 1) / $pitch) * $pitch + $offset}
}

proc place_tile {inst x y orientation} {
  global dbu
  place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] \
    [expr {double($y) / $dbu}]] -orientation $orientation
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# ROW PLAN
set width 0
set height 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [expr {max($width, [$master getWidth])}]
  set height [expr {max($height, [$master getHeight])}]
}
set core_width [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
set tiles_per_row [expr {2 * $width + 2 * $edge_gap <= $core_width ? 2 : 1}]
set row_count [expr {([llength $macros] + $tiles_per_row - 1) / $tiles_per_row}]
set band_count [expr {($row_count + 1) / 2}]
set back_count [expr {($row_count - 1) / 2}]
set band_height [expr {($core_height - 2 * $edge_gap - $row_count * ($height + $track_pitch) \
  - $back_count * $back_gap) / $band_count}]
if {$band_height < 3 * $halo} {
  error "macros.tcl: [llength $macros] macros leave no logic band in the core"
}

set x_left [snap_up [expr {[$core xMin] + $edge_gap}] $m2_pitch $m2_offset]
set x_right [expr {$x_left + (($core_width - $width - 2 * $edge_gap) / $column_pitch) \
  * $column_pitch}]

# PLACEMENT
set y [expr {[$core yMin] + $edge_gap}]
for {set row 0} {$row < $row_count} {incr row} {
  if {$row % 2 == 0} {
    set orientation MX
    set y [snap_up $y $track_pitch [expr {$pin_middle - $height}]]
  } else {
    set orientation R0
    set y [snap_up $y $track_pitch [expr {-$pin_middle}]]
  }
  for {set tile 0} {$tile < $tiles_per_row} {incr tile} {
    set index [expr {$row * $tiles_per_row + $tile}]
    if {$index >= [llength $macros]} {
      break
    }
    set x [expr {$tile == 0 ? $x_left : $x_right}]
    place_tile [lindex $macros $index 1] $x $y $orientation
  }
  puts [format "MACRO row %d: %s at y %.2f um" $row $orientation [expr {double($y) / $dbu}]]

  set y [expr {$y + $height + ($row % 2 == 0 ? $band_height : $back_gap)}]
}
