`verilator_config

// The bench adds 32-bit constants from mtf_defs.vh to 64-bit cycle counts
// and stores field slices in int variables, so zero extension is intended.
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
