[tasks]
data
control

[options]
mode prove
depth 36

[engines]
smtbmc --basecase --syn yices
smtbmc --induction --syn bitwuzla

[script]
read_slang -DMTF_SMALL -DMTF_WIDE --no-implicit-memories --top ht_readout_once_prop mtf_ht_array.v mtf_ht_suppress.v mtf_ht_rank.v mtf_ht_window.v mtf_ht_readout.v mtf_ht.v ht_readout_once_prop.sv
hierarchy -top ht_readout_once_prop
cutpoint w:u_dut.u_readout.rd_lower w:u_dut.u_readout.rd_upper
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

# Assertions of the task
# The control task proves the set markers and the inv_ invariants without
# the data properties. The data task proves the count and the cells and
# takes everything the control task proves as assumptions.
select -set data n:*set_count n:*cell_once
control: chformal -assert -remove @data
data: chformal -assert -assert2assume t:* @data %d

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
