source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/timing.rpt

# CLEAR ARCS
# The flow rewrites the constraint file for this step and drops its Tcl
# variables, so the clear arcs of the top's synchronizers are enabled again.
if {$::env(DESIGN_NAME) == "mtf_top"} {
  set ::sta_preset_clear_arcs_enabled 1
}

# ELECTRICAL REPAIR
# The synthesized netlist has no buffer trees, so a wide fanout would read as
# a slow logic path. Replace the synthesis buffers and repair slew,
# capacitance and fanout as the floorplan and placement steps will.
remove_buffers
repair_design -pre_placement

# SIZE
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_count 0
set cell_area 0.0
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
puts [format "GROUP size: %d cells (%.0f um^2), %d macros (%.0f um^2)" \
  $cell_count $cell_area $macro_count $macro_area]

# SIZE PER UNIT
# In the top-level run the unit netlists are linked under their instance
# names, so a cell is charged to the instance before the first slash. Cells of
# the glue, the buffers of the repair above and every cell of a run on one
# unit go to "top".
set units {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  set unit top
  if {[regexp {^([^/]+)/} $name match prefix]} {
    set unit $prefix
  }
  if {![dict exists $units $unit]} {
    dict set units $unit {0 0 0.0 0}
  }
  lassign [dict get $units $unit] count flops area macros
  set master [$inst getMaster]
  set size [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr count
    if {[$master isSequential]} {
      incr flops
    }
  }
  dict set units $unit [list $count $flops [expr {$area + $size}] $macros]
}

# PATH GROUPS
group_path -name in2out -from [all_inputs -no_clocks] -to [all_outputs]
group_path -name in2reg -from [all_inputs -no_clocks]
group_path -name reg2out -to [all_outputs]

# REPORT
set groups {clk in2reg reg2out in2out}
set verdict PASS
set out [open $report w]
close $out

foreach group $groups {
  set name [expr {$group == "clk" ? "reg2reg" : $group}]
  set paths [find_timing_paths -path_delay max -scenes slow -path_group $group \
    -group_path_count 1 -sort_by_slack]
  if {![llength $paths]} {
    puts "GROUP $name: no paths"
    if {$name == "reg2reg"} {
      set verdict FAIL
    }
    continue
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts [format "GROUP %s: worst setup slack %.3f ns (slow), %s -> %s" $name $slack $start $end]
  if {$name == "reg2reg" && $slack < 0} {
    set verdict FAIL
  }
  report_checks -path_delay max -scenes slow -path_group $group -group_path_count 1 \
    -fields {fanout cap slew} >> $report
  report_checks -path_delay max -scenes slow -path_group $group -group_path_count 40 \
    -endpoint_path_count 1 -slack_max 0 -format end >> $report
}

# REGISTER PATHS PER UNIT
# Worst register-to-register setup path that ends in each unit.
set registers [all_registers -cells]
set unit_regs {}
foreach cell $registers {
  set unit top
  if {[regexp {^([^/]+)/} [get_full_name $cell] match prefix]} {
    set unit $prefix
  }
  dict lappend unit_regs $unit $cell
}
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] count flops area macros
  set slack_text "no register paths"
  if {[dict size $units] == 1} {
    set slack_text "see reg2reg"
  } elseif {[dict exists $unit_regs $unit]} {
    set paths [find_timing_paths -path_delay max -scenes slow -from $registers \
      -to [dict get $unit_regs $unit] -group_path_count 1 -sort_by_slack]
    if {[llength $paths]} {
      set path [lindex $paths 0]
      set slack_text [format "worst reg2reg slack %.3f ns, %s -> %s" [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    }
  }
  puts [format "UNIT %s: %d cells, %d flops, %.0f um^2, %d macros, %s" \
    $unit $count $flops $area $macros $slack_text]
}

# ENGINE START
# Each Kalman engine takes its start from one register of the mtf_kf glue and
# spreads it widely inside, so the worst path from that register is reported
# on its own wherever it is linked with an engine.
set start_regs [get_cells -quiet {eng_start_reg* u_kf/eng_start_reg*}]
if {[llength $start_regs]} {
  set paths [find_timing_paths -path_delay max -scenes slow -from $start_regs \
    -group_path_count 1 -sort_by_slack]
  if {[llength $paths]} {
    set path [lindex $paths 0]
    puts [format "GROUP start: worst setup slack %.3f ns (slow), %s -> %s" \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    report_checks -path_delay max -scenes slow -from $start_regs -group_path_count 1 \
      -fields {fanout cap slew} >> $report
  }
}

# RESET INPUTS
# The electrical repair buffers each reset net down to the library's default
# maximum fanout of 8, so a reset input is timed through its own tree like any
# other input. Each line gives the loads left on the port's net and the delay
# from the port to the end of the worst path.
puts "GROUP fanout: [sta::max_fanout_violation_count] nets above the maximum fanout after repair"
set reset_ends [list ports [all_outputs] flops [all_registers -data_pins]]
foreach port [get_ports -quiet {rst_n presetn frame_rst_n}] {
  set name [get_full_name $port]
  set loads [llength [get_pins -quiet -of_objects [get_nets $name]]]
  foreach {end pins} $reset_ends {
    foreach {check delay scene} {setup max slow hold min fast} {
      set paths [find_timing_paths -path_delay $delay -scenes $scene -from $port -to $pins \
        -group_path_count 1 -sort_by_slack]
      if {![llength $paths]} {
        if {$end == "flops"} {
          puts "GROUP reset $name to flops: no $check paths"
          set verdict FAIL
        }
        continue
      }
      set path [lindex $paths 0]
      set points [get_property $path points]
      set delay_ns [expr {[get_property [lindex $points end] arrival] \
        - [get_property [lindex $points 0] arrival]}]
      puts [format "GROUP reset %s to %s: %d loads on the port net, worst %s slack %.3f ns (%s), %.3f ns from the port to %s" \
        $name $end $loads $check [get_property $path slack] $scene $delay_ns \
        [get_full_name [get_property $path endpoint]]]
      report_checks -path_delay $delay -scenes $scene -from $port -to $pins -group_path_count 1 \
        -fields {fanout cap slew} >> $report
    }
  }
}

set hold_paths [find_timing_paths -path_delay min -scenes fast -group_path_count 1 -sort_by_slack]
if {[llength $hold_paths]} {
  set path [lindex $hold_paths 0]
  puts [format "GROUP hold: worst hold slack %.3f ns (fast, ideal clock), %s -> %s" \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
  report_checks -path_delay min -scenes fast -group_path_count 1 -fields {fanout cap slew} >> $report
}

puts "VERDICT $verdict"

# HOLD REPAIR
# The layout of a unit repairs hold against the minimum input delays of the
# constraint file, so the model is written after the same repair here, with
# an ideal clock and no margin. The reports above stay those of the netlist
# before it. mtf_top has no layout of its own.
if {$::env(DESIGN_NAME) != "mtf_top"} {
  set cells_before [llength [$block getInsts]]
  repair_timing -hold -hold_margin 0
  set added [expr {[llength [$block getInsts]] - $cells_before}]
  set hold_paths [find_timing_paths -path_delay min -scenes fast -group_path_count 1 -sort_by_slack]
  if {[llength $hold_paths]} {
    set path [lindex $hold_paths 0]
    puts [format "GROUP hold repaired: %d cells added, worst hold slack %.3f ns (fast, ideal clock), %s -> %s" \
      $added [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

# TIMING MODELS
# One Liberty cell of the unit's port timing per corner, so that the level
# above can be timed without loading this netlist.
foreach scene {slow fast} {
  write_timing_model -scene $scene -library_name $::env(DESIGN_NAME)_$scene \
    -cell_name $::env(DESIGN_NAME) $::env(RESULTS_DIR)/model_$scene.lib
}
