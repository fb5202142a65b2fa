# HOLD BUFFER CAP
# repair_timing stops with an error once its new buffers reach a share of the
# design's instances (20 % by default, at most 100 %). A piece laid out with
# its children as shells has few cells and thousands of ports, and with
# outputs held 0.2 ns after the clock mtf_kf_update needs about two hold
# buffers for each of its cells. The repairs after clock-tree synthesis and
# global routing therefore run at the largest cap, and a repair that reaches
# it is run again, up to MTF_REPAIR_ROUNDS times. Each round keeps the
# buffers of the round before.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  for {set round 1} {1} {incr round} {
    if {![catch {flow_repair_timing_helper {*}$args -max_buffer_percent 100} message]} {
      return
    }
    if {![string match "*RSZ-0060*" $message] || $round >= $::env(MTF_REPAIR_ROUNDS)} {
      error $message
    }
    puts "repair_cap.tcl: buffer cap reached, repair round [expr {$round + 1}]"
  }
}
