`verilator_config

// Every module includes the whole of mtf_defs.vh and uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/mtf_defs.vh" -match "*"
