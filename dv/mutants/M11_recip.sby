[tasks]
bound
cover

[options]
bound: mode prove
bound: depth 6
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories --top mtf_kf_recip mtf_kf_recip.v mutant_m11_recip_prop.sv
prep -top mtf_kf_recip
memory_map -rom-only
flatten
opt -full
setundef -undriven -anyseq
setundef -anyseq
opt_clean
stat

[files]
rtl/mtf_defs.vh
rtl/mtf_kf_recip_table.vh
rtl/mtf_kf_recip.v
dv/mutants/mutant_m11_recip_prop.sv
