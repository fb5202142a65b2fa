[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DMTF_SMALL -DMTF_WIDE --no-implicit-memories --top stub_buf_banks_prop mtf_ram_1r1w.v mtf_stub_buf.v stub_buf_banks_prop.sv
prep -top stub_buf_banks_prop
flatten
opt -full
setundef -undriven -anyseq
setundef -anyseq
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_ram_1r1w.v
rtl/mtf_stub_buf.v
formal/stub_buf_banks_prop.sv
