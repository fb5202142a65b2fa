[tasks]
counts
cover

[options]
counts: mode prove
counts: depth 2
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --top mutant_m28_counts_prop mtf_track_sel_cmp_gate.v mutant_m28_counts_prop.sv
prep
flatten
opt -full
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
rtl/mtf_defs.vh
build/mutants/eqy/M28/gate/mtf_track_sel_cmp_gate.v
dv/mutants/mutant_m28_counts_prop.sv
