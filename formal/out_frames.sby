[tasks]
ready
stall

[options]
mode bmc
ready: depth 272
stall: depth 240

[engines]
abc bmc3

[script]
ready: read_slang -DMTF_SMALL --no-implicit-memories -G READY_HIGH=1 --top out_frames_prop mtf_out.v out_frames_prop.sv
stall: read_slang -DMTF_SMALL --no-implicit-memories --top out_frames_prop mtf_out.v out_frames_prop.sv
prep -top out_frames_prop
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
formal/out_frames_prop.sv
