[options]
mode bmc
depth 49
skip 48

[engines]
smtbmc --nopresat bitwuzla

[script]
# Step 48 only. Steps 0 to 46, before the first close can come, are
# checked by link_rx_vote_early.
read_slang --no-implicit-memories --top mtf_link_rx mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v link_rx_vote_prop.sv
hierarchy -top mtf_link_rx

# Stub words and the parity of the deskew head
cutpoint w:g_lane[*].u_lane.fifo_head w:g_lane[*].u_lane.raw_stub_reg

prep -top mtf_link_rx
flatten
opt -full
setundef -undriven -anyseq
chformal -lower

# Assertions of this split
# A ? stands for each bracket of the generate block names.
select -set keep n:*g_flag?[012345]?.lane_mismatch
delete t:$assert @keep %d t:$cover
select -assert-count 6 t:$assert
select -set coi t:$check t:$assert %u t:$assume %u t:$cover %u %ci*
delete @coi %n
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_crc16_64.v
rtl/mtf_link_lane.v
rtl/mtf_link_rx.v
formal/link_rx_vote_prop.sv
