# HOLD BUFFER CAP
# repair_timing stops at 20 % of the design's instances in new buffers. A
# piece laid out with its children as shells has few cells and thousands of
# ports, and with outputs held 0.2 ns after the clock mtf_kf_update needed
# more hold buffers than that, so the cap is raised in the repairs after
# clock-tree synthesis and global routing. The flow's own helper does not
# pass the option.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent $::env(MTF_MAX_BUFFER_PERCENT)
}
