[tasks]
ready
stall

[options]
mode bmc
ready: depth 300
stall: depth 300

[engines]
abc bmc3

[script]
ready: read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_kf_update --blackboxed-module mtf_ram_1p -G READY_HIGH=1 --top event_once_prop mtf_reset_sync.v mtf_ram_1p.v mtf_ram_1r1w.v mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v mtf_stub_fmt.v mtf_stub_buf.v mtf_ht_array.v mtf_ht_suppress.v mtf_ht_rank.v mtf_ht_window.v mtf_ht_readout.v mtf_ht.v mtf_stub_collect_cand.v mtf_stub_collect.v mtf_rz_seed.v mtf_rz_filter.v mtf_kf_recip.v mtf_kf_update.v mtf_kf_prep.v mtf_kf_engine.v mtf_kf.v mtf_track_sel_popcount.v mtf_track_sel_cmp.v mtf_track_sel_rank.v mtf_track_sel.v mtf_out.v mtf_regs_stat.v mtf_regs.v mtf_top.v  event_once_prop.sv
stall: read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_kf_update --blackboxed-module mtf_ram_1p --top event_once_prop mtf_reset_sync.v mtf_ram_1p.v mtf_ram_1r1w.v mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v mtf_stub_fmt.v mtf_stub_buf.v mtf_ht_array.v mtf_ht_suppress.v mtf_ht_rank.v mtf_ht_window.v mtf_ht_readout.v mtf_ht.v mtf_stub_collect_cand.v mtf_stub_collect.v mtf_rz_seed.v mtf_rz_filter.v mtf_kf_recip.v mtf_kf_update.v mtf_kf_prep.v mtf_kf_engine.v mtf_kf.v mtf_track_sel_popcount.v mtf_track_sel_cmp.v mtf_track_sel_rank.v mtf_track_sel.v mtf_out.v mtf_regs_stat.v mtf_regs.v mtf_top.v  event_once_prop.sv
hierarchy -top event_once_prop
cutpoint -blackbox
prep -top event_once_prop
async2sync
flatten
opt_clean
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
techmap
setundef -undriven -anyseq
setundef -anyseq
splitnets -driver
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_kf_recip_table.vh
rtl/mtf_reset_sync.v
rtl/mtf_ram_1p.v
rtl/mtf_ram_1r1w.v
rtl/mtf_crc16_64.v
rtl/mtf_link_lane.v
rtl/mtf_link_rx.v
rtl/mtf_stub_fmt.v
rtl/mtf_stub_buf.v
rtl/mtf_ht_array.v
rtl/mtf_ht_suppress.v
rtl/mtf_ht_rank.v
rtl/mtf_ht_window.v
rtl/mtf_ht_readout.v
rtl/mtf_ht.v
rtl/mtf_stub_collect_cand.v
rtl/mtf_stub_collect.v
rtl/mtf_rz_seed.v
rtl/mtf_rz_filter.v
rtl/mtf_kf_recip.v
rtl/mtf_kf_update.v
rtl/mtf_kf_prep.v
rtl/mtf_kf_engine.v
rtl/mtf_kf.v
rtl/mtf_track_sel_popcount.v
rtl/mtf_track_sel_cmp.v
rtl/mtf_track_sel_rank.v
rtl/mtf_track_sel.v
rtl/mtf_out.v
rtl/mtf_regs_stat.v
rtl/mtf_regs.v
rtl/mtf_top.v
formal/event_once_prop.sv
