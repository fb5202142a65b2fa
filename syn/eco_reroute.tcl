source $::env(SCRIPTS_DIR)/load.tcl
erase_non_stage_variables route
load_design 5_2_route_flow.odb 5_1_grt.sdc
set_propagated_clock [all_clocks]
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

# VIOLATIONS
# The names in the report are the database names, escapes included.
set nets {}
set boxes {}
set report [open $::env(REPORTS_DIR)/5_route_drc_flow.rpt]
while {[gets $report line] >= 0} {
  if {[regexp {^\s*srcs:} $line]} {
    foreach token [regexp -all -inline {net:\S+} $line] {
      set net [$block findNet [string range $token 4 end]]
      if {$net == "NULL"} {
        error "ECO net [string range $token 4 end] not in the database"
      }
      lappend nets $net
    }
  } elseif {[regexp {bbox = \(([-0-9.]+), ([-0-9.]+)\) - \(([-0-9.]+), ([-0-9.]+)\) on Layer (\S+)} \
      $line -> x1 y1 x2 y2 layer]} {
    lappend boxes [list $layer {*}[lmap value [list $x1 $y1 $x2 $y2] {expr {round($value * $dbu)}}]]
  }
}
close $report
if {![llength $nets]} {
  error "ECO found no net in 5_route_drc_flow.rpt"
}

# NEIGHBOURS
# With MTF_ECO_MARGIN (um) above zero, every net with a wire or via on the
# layer of a violation within that distance of its box is rerouted as well.
set margin 0
if {[env_var_exists_and_non_empty MTF_ECO_MARGIN]} {
  set margin [expr {round($::env(MTF_ECO_MARGIN) * $dbu)}]
}
proc shape_layers {shape} {
  if {![$shape isVia]} {
    return [list [[$shape getTechLayer] getName]]
  }
  set via [$shape getTechVia]
  if {$via == "NULL"} {
    set via [$shape getVia]
  }
  return [list [[$via getBottomLayer] getName] [[$via getTopLayer] getName]]
}
if {$margin > 0} {
  set path [odb::dbWirePath]
  set path_shape [odb::dbWirePathShape]
  set iterator [odb::dbWirePathItr]
  foreach net [$block getNets] {
    set wire [$net getWire]
    if {$wire == "NULL" || [$net isSpecial] || $net in $nets} {
      continue
    }
    set near 0
    $iterator begin $wire
    while {!$near && [$iterator getNextPath $path]} {
      while {!$near && [$iterator getNextShape $path_shape]} {
        set shape [$path_shape cget -shape]
        set layers [shape_layers $shape]
        foreach box $boxes {
          lassign $box layer x1 y1 x2 y2
          if {$layer in $layers
              && [$shape xMin] <= $x2 + $margin && [$shape xMax] >= $x1 - $margin
              && [$shape yMin] <= $y2 + $margin && [$shape yMax] >= $y1 - $margin} {
            set near 1
            break
          }
        }
      }
    }
    if {$near} {
      lappend nets $net
    }
  }
}
set nets [lsort -unique $nets]
puts "ECO rerouting [llength $nets] nets:"
foreach net $nets {
  puts "  [$net getName]"
}

# WIRES
# The nets keep their guides from global routing. The incremental global
# route reroutes only nets whose pins have moved, and on these it rerouted
# none, so only the detailed router is run again.
foreach net $nets {
  odb::dbWire_destroy [$net getWire]
}

# DETAILED ROUTE
set additional_args ""
append_env_var additional_args dbProcessNode -db_process_node 1
append_env_var additional_args OR_SEED -or_seed 1
append_env_var additional_args OR_K -or_k 1
append_env_var additional_args VIA_IN_PIN_MIN_LAYER -via_in_pin_bottom_layer 1
append_env_var additional_args VIA_IN_PIN_MAX_LAYER -via_in_pin_top_layer 1
append_env_var additional_args DISABLE_VIA_GEN -disable_via_gen 0
append_env_var additional_args REPAIR_PDN_VIA_LAYER -repair_pdn_vias 1
append_env_var additional_args DETAILED_ROUTE_END_ITERATION -droute_end_iter 1
append additional_args " -verbose 1 -drc_report_iter_step 5"
set route_args [concat [list \
  -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt \
  -output_maze $::env(RESULTS_DIR)/maze.log] \
  $additional_args]
log_cmd detailed_route {*}$route_args

if {!$::env(SKIP_ANTENNA_REPAIR_POST_DRT)
    && [env_var_exists_and_non_empty MAX_REPAIR_ANTENNAS_ITER_DRT]} {
  set iteration 1
  if {[repair_antennas]} {
    detailed_route {*}$route_args
  }
  while {[check_antennas] && $iteration < $::env(MAX_REPAIR_ANTENNAS_ITER_DRT)} {
    repair_antennas
    detailed_route {*}$route_args
    incr iteration
  }
}

check_antennas -report_file $::env(REPORTS_DIR)/drt_antennas.log
if {![design_is_routed]} {
  error "Design has unrouted nets."
}
orfs_write_db $::env(RESULTS_DIR)/5_2_route.odb
