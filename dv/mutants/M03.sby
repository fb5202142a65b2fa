# The proof runs in the small configuration (MTF_SMALL, 2 column pairs). At
# full size neither yices nor bitwuzla finished the induction step of the
# same miter in 5 minutes.
[tasks]
small
cover

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top mutant_m03_miter mtf_ht_array.v mtf_ht_array_gate.v mutant_m03_miter.sv
hierarchy -top mutant_m03_miter
proc
opt_clean
setundef -undriven -anyseq
setundef -anyseq
opt_clean
stat

[files]
rtl/mtf_defs.vh
rtl/mtf_ht_array.v
build/mutants/eqy/M03/gate/mtf_ht_array_gate.v
dv/mutants/mutant_m03_miter.sv
