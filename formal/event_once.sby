[tasks]
ready
stall

[options]
mode bmc
ready: depth 310
stall: depth 240

[engines]
abc bmc3

[script]
ready: read_slang -DMTF_SMALL --no-implicit-memories -G READY_HIGH=1 --top event_once_prop mtf_out.v event_once_prop.sv
stall: read_slang -DMTF_SMALL --no-implicit-memories --top event_once_prop mtf_out.v event_once_prop.sv
prep -top event_once_prop
flatten
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_out.v
formal/event_once_prop.sv
