current_design $::env(DESIGN_NAME)

# CLOCK
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# PORTS
# Every port is registered at its far end in a block on the same clock. The
# neighbour gets 30 % of the period on each side. For hold, a neighbour's flop
# changes an input no earlier than 0.2 ns after the clock, and an output must
# stay stable for 0.2 ns after it, which covers the 0.23 ns that the fastest
# flop-to-port path reached in the join of unit models at the fast corner.
set io_max [expr {0.3 * $clk_period}]
set io_hold 0.2
set data_inputs [all_inputs -no_clocks]

# I/O CLOCK
# The virtual clock gets a source latency because clock-tree synthesis marks
# every clock propagated, virtual ones too, and OpenSTA then drops a network
# latency. clk gets the same figure as ideal latency, so that every slack
# before clock-tree synthesis is that of a zero latency.
set io_clock clk
if {[info exists ::env(MTF_IO_CLOCK_LATENCY)] && $::env(MTF_IO_CLOCK_LATENCY) > 0} {
  set io_clock clk_io
  create_clock -name clk_io -period $clk_period
  set_clock_latency -source $::env(MTF_IO_CLOCK_LATENCY) [get_clocks clk_io]
  set_clock_latency $::env(MTF_IO_CLOCK_LATENCY) [get_clocks clk]
}

set_input_delay -max $io_max -clock $io_clock $data_inputs
set_input_delay -min $io_hold -clock $io_clock $data_inputs
set_output_delay -max $io_max -clock $io_clock [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock $io_clock [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# RESETS
# At the top the reset ports are timed as data inputs, because a fall clears
# the synchronizers at once and reaches the gated ports and the units within
# the cycle. OpenSTA leaves clear arcs out of its search by default, so they
# are enabled here. Inside a unit the reset is an ordinary synchronous input.
if {$::env(DESIGN_NAME) == "mtf_top"} {
  set ::sta_preset_clear_arcs_enabled 1
}
