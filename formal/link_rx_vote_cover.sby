[options]
mode cover
depth 50

[engines]
smtbmc --nopresat yices

[script]
read_slang --no-implicit-memories --top mtf_link_rx mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v link_rx_vote_prop.sv
hierarchy -top mtf_link_rx

# Stub words and the parity of the deskew head
cutpoint w:g_lane[*].u_lane.fifo_head w:g_lane[*].u_lane.raw_stub_reg

prep -top mtf_link_rx
flatten
opt -full
setundef -undriven -anyseq
chformal -lower
select -assert-count 26 t:$assert
select -assert-count 3 t:$cover
select -set coi t:$check t:$assert %u t:$assume %u t:$cover %u %ci*
delete @coi %n
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_crc16_64.v
rtl/mtf_link_lane.v
rtl/mtf_link_rx.v
formal/link_rx_vote_prop.sv
