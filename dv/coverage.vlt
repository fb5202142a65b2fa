`verilator_config

// Bench and checker code does not count towards the design figures.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/checkers/*"
coverage_off -file "*dv/unit/*"

// Default items that cannot be reached. dv/coverage.py checks that each
// range still starts on a default item, since RTL edits move the lines.

// The output state register holds only its three states once out of reset.
coverage_off -file "*rtl/mtf_out.v" -lines 592-593

// A write to a layer offset without a field ends with pslverr, so write_done
// never comes with another field value.
coverage_off -file "*rtl/mtf_regs.v" -lines 565-566

// The seed table lists all 256 indices.
coverage_off -file "*rtl/mtf_kf_recip_table.vh" -lines 267
