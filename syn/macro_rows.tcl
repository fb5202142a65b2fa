# MACRO ROWS
# The SRAM macros have all their pins on one long edge and cover Metal1 to
# Metal3, so a net can cross a row only above it or beside it. They are
# placed in rows of as many tiles as the core width takes, in name order so
# that the tiles of a bank or lane share a row. Rows alternate between
# mirrored (pins up) and upright (pins down), so every pin edge faces a logic
# band, and the backs of the rows between two bands sit close together.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set edge_gap [expr {10 * $dbu}]
set back_gap [expr {10 * $dbu}]
set tile_gap [expr {10 * $dbu}]  ;# least gap between tiles of a row
set halo [expr {20 * $dbu}]  ;# the least band is three halos tall

# The pins are 0.26 um squares on a pitch that does not follow the Metal2
# tracks, so each macro is set to run a Metal3 track (0.48 um pitch) through
# the middle of its pin row. Off the grid the router reports pins it cannot
# reach. The tiles of a row keep the x offset of the first on both the Metal2
# and Metal3 pitches (3.36 um).
set track_pitch [expr {round(0.48 * $dbu)}]
set pin_middle [expr {round(0.13 * $dbu)}]
set column_pitch [expr {round(3.36 * $dbu)}]

# No x offset puts every Metal2 pin of a tile on a Metal2 track (0.42 um
# pitch), because the pins do not follow that pitch. The tile origin is set
# at the offset past a track, on the 5 nm grid, that puts a track through the
# most signal pins (0.25 um and 225 of 342 pins for the 64x64 tile).
set m2_pitch [expr {round(0.42 * $dbu)}]
set grid [expr {round(0.005 * $dbu)}]

proc m2_offset {master} {
  global m2_pitch grid
  set spans {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "Metal2"} {
          lappend spans [list [$box xMin] [$box xMax]]
        }
      }
    }
  }
  set best_offset 0
  set best_count -1
  for {set offset 0} {$offset < $m2_pitch} {incr offset $grid} {
    set count 0
    foreach span $spans {
      lassign $span low high
      if {(($high + $offset) / $m2_pitch) * $m2_pitch >= $low + $offset} {
        incr count
      }
    }
    if {$count > $best_count} {
      set best_offset $offset
      set best_count $count
    }
  }
  return [list $best_offset $best_count [llength $spans]]
}

proc snap_up {value pitch offset} {
  set offset [expr {(($offset % $pitch) + $pitch) % $pitch}]
  expr {(($value - $offset + $pitch - 1) / $pitch) * $pitch + $offset}
}

# place_macro would move each tile until one pin is centred on a Metal2
# track, which undoes the offset above, so the tiles are placed through the
# database.
# With MTF_PLACE_MACRO=1 the tiles go through place_macro from an unsnapped
# origin instead. That is how the passing mtf_stub_fmt layout was placed
# (0.36 um past a track, 217 pins), and the database placement above did not
# route there.
set use_place_macro [expr {[info exists ::env(MTF_PLACE_MACRO)] && $::env(MTF_PLACE_MACRO) == 1}]

proc place_tile {inst x y orientation} {
  global dbu use_place_macro
  if {$use_place_macro} {
    place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] \
      [expr {double($y) / $dbu}]] -orientation $orientation
    return
  }
  $inst setOrient $orientation
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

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
set tiles_per_row [expr {max(1, ($core_width - 2 * $edge_gap + $tile_gap) / ($width + $tile_gap))}]
set row_count [expr {([llength $macros] + $tiles_per_row - 1) / $tiles_per_row}]
set band_count [expr {($row_count + 1) / 2}]
set back_count [expr {($row_count - 1) / 2}]
set band_height [expr {($core_height - 2 * $edge_gap - $row_count * ($height + $track_pitch) \
  - $back_count * $back_gap) / $band_count}]
if {$band_height < 3 * $halo} {
  error "macro_rows.tcl: [llength $macros] macros leave no logic band in the core"
}

lassign [m2_offset [[lindex $macros 0 1] getMaster]] m2_offset on_track signal_pins
set x_left [expr {[$core xMin] + $edge_gap}]
if {!$use_place_macro} {
  set x_left [snap_up $x_left $m2_pitch $m2_offset]
}
set column_step 0
if {$tiles_per_row > 1} {
  set column_step [expr {(($core_width - $width - 2 * $edge_gap) / ($tiles_per_row - 1) \
    / $column_pitch) * $column_pitch}]
}
puts [format "MACRO rows of %d tiles, %.2f um apart, band %.2f um, Metal2 offset %.3f um\
  (%d of %d signal pins on a track)" $tiles_per_row [expr {double($column_step) / $dbu}] \
  [expr {double($band_height) / $dbu}] [expr {double($m2_offset) / $dbu}] $on_track $signal_pins]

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
    set x [expr {$x_left + $tile * $column_step}]
    place_tile [lindex $macros $index 1] $x $y $orientation
  }
  puts [format "MACRO row %d: %s at y %.2f um" $row $orientation [expr {double($y) / $dbu}]]

  set y [expr {$y + $height + ($row % 2 == 0 ? $band_height : $back_gap)}]
}
