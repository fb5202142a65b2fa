[options]
mode bmc
depth 150

[engines]
abc bmc3

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top ht_readout_once_prop mtf_ht_array.v mtf_ht_suppress.v mtf_ht_rank.v mtf_ht_window.v mtf_ht_readout.v mtf_ht.v ht_readout_once_prop.sv
prep -top ht_readout_once_prop
flatten
opt -full
peepopt
wreduce
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
splitnets -driver
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_ht_array.v
rtl/mtf_ht_suppress.v
rtl/mtf_ht_rank.v
rtl/mtf_ht_window.v
rtl/mtf_ht_readout.v
rtl/mtf_ht.v
formal/ht_readout_once_prop.sv
