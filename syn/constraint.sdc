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

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs

# The geometry write data runs from a flop in mtf_regs to the SRAM data pins
# of mtf_stub_fmt with no logic between, 0.27 ns after the clock at the fast
# corner when the top is timed from the unit models. Its minimum delay is set
# below that, so the hold repair of mtf_stub_fmt covers the path.
set geo_data [get_ports -quiet geo_wdata*]
if {[llength $geo_data] > 0} {
  set_input_delay -min 0.25 -clock clk $geo_data
}
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# RESETS
# The top-level reset ports assert the synchronizers asynchronously and are
# released through their two flops, so the ports themselves are not timed.
# Inside a unit the reset is an ordinary synchronous data input.
if {$::env(DESIGN_NAME) == "mtf_top"} {
  set_false_path -from [get_ports {rst_n presetn}]
}
