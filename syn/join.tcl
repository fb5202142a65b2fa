# LIBRARIES
# The cells of the platform and the macros, then each part's timing model.
define_corners slow fast
foreach scene {slow fast} {
  foreach lib $::env([string toupper $scene]_LIB_FILES) {
    read_liberty -corner $scene $lib
  }
  foreach part $::env(MTF_PARTS) {
    read_liberty -corner $scene $::env(MTF_PART_DIR)/$part/model_$scene.lib
  }
}
foreach lef [list $::env(TECH_LEF) $::env(SC_LEF) {*}$::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}

# PART VIEWS
# OpenROAD links a Liberty cell only through a LEF macro, so each model gets
# one with its pins and nothing else. A bus is listed by name and by bit,
# and only the bits are pins.
set lef_file $::env(RESULTS_DIR)/parts.lef
set out [open $lef_file w]
puts $out "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;"
foreach part $::env(MTF_PARTS) {
  set pins [get_lib_pins -of_objects [lindex [get_lib_cells */$part] 0]]
  set buses {}
  foreach pin $pins {
    if {[regexp {^(.*)\[[0-9]+\]$} [get_name $pin] match bus]} {
      dict set buses $bus 1
    }
  }
  puts $out "MACRO $part\n  CLASS BLOCK ;\n  SIZE 10 BY 10 ;"
  foreach pin $pins {
    set name [get_name $pin]
    if {[dict exists $buses $name]} {
      continue
    }
    puts $out "  PIN $name\n    DIRECTION [string toupper [get_property $pin direction]] ;"
    puts $out "    PORT\n      LAYER Metal2 ;\n        RECT 0 0 0.1 0.1 ;\n    END\n  END $name"
  }
  puts $out "END $part"
}
puts $out "END LIBRARY"
close $out
read_lef $lef_file

read_verilog $::env(MTF_GLUE)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set report $::env(REPORTS_DIR)/join.rpt
set out [open $report w]
close $out

# GLUE REPAIR
# The glue is repaired as timing.tcl repairs a unit, so that the model of a
# joined unit comes from glue with its buffer trees. The parts were repaired
# in their own runs before their models were written.
set block [ord::get_db_block]
set cells_before [llength [$block getInsts]]
remove_buffers
repair_design -pre_placement
if {$::env(DESIGN_NAME) != "mtf_top"} {
  repair_timing -hold -hold_margin 0
}
puts "JOIN glue repair: $cells_before instances before, [llength [$block getInsts]] after"

# PARTS
set part_cells {}
foreach part $::env(MTF_PARTS) {
  foreach cell [get_cells -quiet -filter "ref_name == $part" *] {
    lappend part_cells $cell
  }
}
set part_names [lsort [lmap cell $part_cells {get_full_name $cell}]]
puts "JOIN parts: [llength $part_cells] instances ([join $part_names {, }])"
if {![llength $part_cells]} {
  puts "VERDICT FAIL"
  return
}
set part_clocks [get_pins -quiet -of_objects $part_cells -filter "direction == input && is_clock"]
set part_inputs [get_pins -quiet -of_objects $part_cells -filter "direction == input"]

proc path_text {path} {
  format "%.3f ns, %s -> %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]
}

# PATHS AT PARTS
# Part to part through the glue, then every path that starts or ends at a
# part, at the slow corner for setup and at both corners for hold. The
# verdict takes the second, which holds the paths between the glue and its
# parts. Hold is checked at the slow corner too, because the SRAM macros need
# more hold time there than at the fast corner.
set checks {setup max slow hold min fast hold min slow}
set verdict PASS
foreach {check delay scene} $checks {
  set between [find_timing_paths -path_delay $delay -scenes $scene -from $part_clocks \
    -to $part_inputs -group_path_count 1 -sort_by_slack]
  if {[llength $between]} {
    puts "JOIN part to part, $check $scene: worst slack [path_text [lindex $between 0]]"
    report_checks -path_delay $delay -scenes $scene -from $part_clocks -to $part_inputs \
      -group_path_count 1 -fields {fanout cap slew} >> $report
    report_checks -path_delay $delay -scenes $scene -from $part_clocks -to $part_inputs \
      -group_path_count 50 -endpoint_path_count 1 -format end >> $report
  } else {
    puts "JOIN part to part, $check $scene: no paths"
  }
  # Each search frees the paths of the one before, so only text is kept.
  set found {}
  foreach {from to} [list -from $part_clocks -to $part_inputs] {
    set paths [find_timing_paths -path_delay $delay -scenes $scene $from $to \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths]} {
      set path [lindex $paths 0]
      lappend found [list [get_property $path slack] [path_text $path]]
    }
  }
  if {![llength $found]} {
    puts "JOIN at parts, $check $scene: no paths"
    set verdict FAIL
    continue
  }
  lassign [lindex [lsort -real -index 0 $found] 0] slack text
  puts "JOIN at parts, $check $scene: worst slack $text"
  if {$slack < 0} {
    set verdict FAIL
  }
}

# RESET PATHS
# A reset port is a data input on the port budget. Its fall reaches the ports
# and the units through the synchronizers' clear arcs (see constraint.sdc),
# its rise meets recovery and removal at the synchronizer flops, and the
# synchronized release leaves those flops for every unit. A join below the
# top has no synchronizer, so only its ports to its parts and flops are
# reported there.
set reset_ports [get_ports -quiet {rst_n presetn frame_rst_n}]
set sync_cells [get_cells -quiet *reset_sync*]
set state_pins $part_inputs
foreach pin [all_registers -data_pins] {
  if {![string match *reset_sync* [get_full_name $pin]]} {
    lappend state_pins $pin
  }
}
set reset_groups [list "reset assertion to state" $reset_ports $state_pins {}]
if {$::env(DESIGN_NAME) == "mtf_top"} {
  set sync_inputs [get_pins -quiet -of_objects $sync_cells -filter "direction == input"]
  set sync_clocks [get_pins -quiet -of_objects $sync_cells -filter "direction == input && is_clock"]
  lappend reset_groups "reset assertion to ports" $reset_ports [all_outputs] {} \
    "reset release at the synchronizers" $reset_ports $sync_inputs asynchronous \
    "reset release to state" $sync_clocks $state_pins {} \
    "reset release to ports" $sync_clocks [all_outputs] {}
}
set reset_checks {setup max slow setup max fast hold min fast hold min slow}

# A group name limits the search to its checks, so that only recovery and
# removal are taken at the synchronizers and not the second flop's data pin.
proc reset_worst {from to delay scene {group {}}} {
  if {![llength $from] || ![llength $to]} {
    return {}
  }
  set options {}
  if {$group != ""} {
    set options [list -path_group $group]
  }
  find_timing_paths -path_delay $delay -scenes $scene -from $from -to $to -group_path_count 1 \
    -sort_by_slack {*}$options
}

foreach {group from to checks} $reset_groups {
  foreach {check delay scene} $reset_checks {
    set paths [reset_worst $from $to $delay $scene $checks]
    if {![llength $paths]} {
      puts "JOIN $group, $check $scene: no paths"
      set verdict FAIL
      continue
    }
    set path [lindex $paths 0]
    puts "JOIN $group, $check $scene: worst slack [path_text $path]"
    if {[get_property $path slack] < 0} {
      set verdict FAIL
    }
    set options [expr {$checks == "" ? {} : [list -path_group $checks]}]
    report_checks -path_delay $delay -scenes $scene -from $from -to $to -group_path_count 1 \
      -fields {fanout cap slew} {*}$options >> $report
  }
}

# RESET RELEASE PER PART
# Every reset pin of a part must be reached from a synchronizer.
if {$::env(DESIGN_NAME) == "mtf_top"} {
  foreach name $part_names {
    set pins [get_pins -quiet [list $name/rst_n $name/presetn $name/frame_rst_n]]
    if {![llength $pins]} {
      continue
    }
    set texts {}
    foreach {check delay scene} $reset_checks {
      set paths [reset_worst $sync_clocks $pins $delay $scene]
      if {![llength $paths]} {
        lappend texts "$check $scene no paths"
        set verdict FAIL
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      lappend texts [format "%s %s %+.3f ns" $check $scene $slack]
      if {$slack < 0} {
        set verdict FAIL
      }
    }
    puts "JOIN reset release to $name ([join [lmap pin $pins {get_name $pin}] {, }]): [join $texts {, }]"
  }
}

# LOGIC AT BOTH ENDS
# A path whose part output comes more than edge_delay after the clock and
# whose part input needs more than edge_delay of setup has logic on both
# sides of the boundary. The limit is about twice a flop's clock-to-output
# delay with a buffer, at the slow corner.
set edge_delay 1.0
set period [get_property [get_clocks clk] period]
set paths [find_timing_paths -path_delay max -scenes slow -from $part_clocks -to $part_inputs \
  -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
set out [open $report a]
puts $out "\nPaths between parts at the slow corner, worst per endpoint (ns)"
puts $out [format "%-8s %-8s %-8s %-8s %-5s %s" slack output glue setup both "start -> end"]
set both 0
foreach path $paths {
  set points [get_property $path points]
  set leave [get_property [lindex $points 0] arrival]
  set arrive [get_property [lindex $points end] arrival]
  set slack [get_property $path slack]
  set setup [expr {$period - $arrive - $slack}]
  set mark [expr {$leave > $edge_delay && $setup > $edge_delay ? "yes" : "no"}]
  if {$mark == "yes"} {
    incr both
    if {$both <= 10} {
      puts [format "JOIN both ends: slack %.3f ns, output %.3f ns, glue %.3f ns, setup %.3f ns, %s -> %s" \
        $slack $leave [expr {$arrive - $leave}] $setup \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    }
  }
  puts $out [format "%-8.3f %-8.3f %-8.3f %-8.3f %-5s %s -> %s" $slack $leave [expr {$arrive - $leave}] \
    $setup $mark [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $out
puts "JOIN both ends: $both of [llength $paths] part input pins have logic at both ends of their worst path"

# WHOLE DESIGN
# Every path of the glue with its parts, top-level ports included.
foreach {check delay scene} $checks {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 -sort_by_slack]
  if {[llength $paths]} {
    puts "JOIN all paths, $check $scene: worst slack [path_text [lindex $paths 0]]"
  }
}

# WATCHED INPUTS
# Part inputs named in MTF_WATCH, each with its worst paths in full.
foreach pattern [expr {[info exists ::env(MTF_WATCH)] ? $::env(MTF_WATCH) : {}}] {
  set pins [get_pins -quiet $pattern]
  if {![llength $pins]} {
    puts "JOIN watch $pattern: no such pin"
    set verdict FAIL
    continue
  }
  foreach {check delay scene} $checks {
    set paths [find_timing_paths -path_delay $delay -scenes $scene -to $pins -group_path_count 1 \
      -sort_by_slack]
    if {![llength $paths]} {
      puts "JOIN watch $pattern, $check $scene: no paths"
      set verdict FAIL
      continue
    }
    puts "JOIN watch $pattern, $check $scene: worst slack [path_text [lindex $paths 0]]"
    report_checks -path_delay $delay -scenes $scene -to $pins -group_path_count 1 \
      -fields {fanout cap slew} >> $report
  }
}

# TIMING MODELS
foreach scene {slow fast} {
  write_timing_model -scene $scene -library_name $::env(DESIGN_NAME)_$scene \
    -cell_name $::env(DESIGN_NAME) $::env(RESULTS_DIR)/model_$scene.lib
}
puts "VERDICT $verdict"
