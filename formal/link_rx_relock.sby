[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top mtf_link_rx mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v link_rx_relock_prop.sv relock_bind.sv
hierarchy -top mtf_link_rx

# Stub words and the parity of the deskew head
cutpoint w:g_lane[*].u_lane.fifo_head w:g_lane[*].u_lane.raw_stub_reg

prep -top mtf_link_rx
flatten
opt -full
setundef -undriven -anyseq
chformal -lower
select -assert-count 2 t:$assert
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[file relock_bind.sv]
bind mtf_link_rx link_rx_relock_prop u_relock_prop (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .cfg_en       (cfg_en),
    .cfg_relock   (cfg_relock),
    .m_raw_start  (m_raw_start),
    .m_raw_tag    (m_raw_tag)
);

[files]
rtl/mtf_defs.vh
rtl/mtf_crc16_64.v
rtl/mtf_link_lane.v
rtl/mtf_link_rx.v
formal/link_rx_relock_prop.sv
