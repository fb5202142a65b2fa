current_design $::env(DESIGN_NAME)

# CLOCK
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# PORTS
# Every port is registered at its far end in a block on the same clock. The
# neighbour gets 30 % of the period on each side. The minimum delays are the
# fastest flop-to-port delay we expect outside (input) and the hold time of a
# receiving flop plus clock skew (output).
set io_max [expr {0.3 * $clk_period}]
set input_min 0.5
set output_min 0.2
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
set_input_delay -min $input_min -clock $io_clock $data_inputs

# The SRAM pins of mtf_stub_fmt are fed from its inputs through the address
# and data muxes only, and the SRAMs need more hold time than a flop. The
# flops of mtf_link_rx and mtf_regs reach these inputs from 0.23 ns after the
# clock at the fast corner when the top is timed from the unit models, so
# the unit's hold repair works against 0.2 ns on every input.
if {$::env(DESIGN_NAME) == "mtf_stub_fmt"} {
  set_input_delay -min 0.2 -clock $io_clock $data_inputs
}

set_output_delay -max $io_max -clock $io_clock [all_outputs]
set_output_delay -min $output_min -clock $io_clock [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# RESETS
# The top-level reset ports assert the synchronizers asynchronously and are
# released through their two flops, so the ports themselves are not timed.
# Inside a unit the reset is an ordinary synchronous data input.
if {$::env(DESIGN_NAME) == "mtf_top"} {
  set_false_path -from [get_ports {rst_n presetn}]
}
