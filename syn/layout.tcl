source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set report $::env(REPORTS_DIR)/layout.rpt
set out [open $report w]
close $out

# SIZE
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
proc box_area {box dbu} {
  expr {double([$box dx]) * [$box dy] / $dbu / $dbu}
}
set cell_count 0
set cell_area 0.0
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set core [$block getCoreArea]
set die_area [box_area $die $dbu]
set core_area [box_area $core $dbu]
puts [format "LAYOUT size: %d cells %.0f um2, %d macros %.0f um2" \
  $cell_count $cell_area $macro_count $macro_area]
puts [format "LAYOUT die: %.1f x %.1f um, core %.1f x %.1f um" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}] \
  [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}]]
puts [format "LAYOUT utilization: %.1f %%" \
  [expr {100.0 * $cell_area / ($core_area - $macro_area)}]]

# ROUTING
# A signal net with two or more pins and no wire is open.
set net_count 0
set open_count 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] == "NULL"} {
    incr open_count
    if {$open_count <= 10} {
      puts "LAYOUT open net: [$net getName]"
    }
  }
}
puts "LAYOUT routing: $net_count nets, $open_count without wires"
puts "LAYOUT routed check: [expr {[design_is_routed -verbose] ? {routed} : {not routed}}]"

# POWER GRID
# Every instance, the SRAM macros with their array supply among them, must
# reach the grid.
foreach net {VDD VSS} {
  set connected [check_power_grid -net $net -error_file $::env(REPORTS_DIR)/grid_$net.rpt]
  puts "LAYOUT power $net: [expr {$connected ? {connected} : {disconnected}}]"
}

# TIMING
# Setup and hold at each corner, with the extracted parasitics and the
# propagated clock tree.
foreach scene {slow fast} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
      -sort_by_slack]
    if {![llength $paths]} {
      puts "LAYOUT $check $scene: no paths"
      continue
    }
    set path [lindex $paths 0]
    puts [format "LAYOUT %s %s: worst slack %.3f ns, %s -> %s" $check $scene \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    report_checks -path_delay $delay -scenes $scene -group_path_count 1 \
      -fields {fanout cap slew} -format full_clock_expanded >> $report
  }
}

# ELECTRICAL
# The fanout count is left out because sta::max_fanout_violation_count crashes
# this OpenROAD build on the final database after read_spef.
puts "LAYOUT electrical: [sta::max_slew_violation_count] slew,\
  [sta::max_capacitance_violation_count] capacitance violations"
