[tasks]
stream
grid

[options]
mode prove

[engines]
abc scorr; dc2; pdr

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top mtf_link_rx mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v contract_mtf_link_rx.sv contract_bind.sv
hierarchy -top mtf_link_rx

# Stub words and the parity of the deskew head
cutpoint w:g_lane[*].u_lane.fifo_head w:g_lane[*].u_lane.raw_stub_reg

prep -top mtf_link_rx
flatten
opt -full
setundef -undriven -anyseq

# Assertions of the task
chformal -lower
stream: select -set keep n:*.raw_spacing n:*.raw_tag_order n:*.raw_tag_held n:*.raw_valid_window n:*.close_time n:*.close_tag_match
grid: select -set keep n:*.raw_start_on_grid n:*.raw_tag_is_slot
stream: select -assert-count 6 t:$assert @keep %i
grid: select -assert-count 2 t:$assert @keep %i
delete t:$assert @keep %d
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[file contract_bind.sv]
bind mtf_link_rx mtf_link_rx_contract #(
    .UNIT_PROOF(1)
) u_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .cfg_en        (cfg_en),
    .cfg_relock    (cfg_relock),
    .m_raw_valid   (m_raw_valid),
    .m_raw_start   (m_raw_start),
    .m_raw_tag     (m_raw_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id)
);

[files]
rtl/mtf_defs.vh
rtl/mtf_crc16_64.v
rtl/mtf_link_lane.v
rtl/mtf_link_rx.v
formal/contract_mtf_link_rx.sv
