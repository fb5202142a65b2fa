[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_link_rx --blackboxed-module mtf_stub_fmt --blackboxed-module mtf_stub_buf --blackboxed-module mtf_ht --blackboxed-module mtf_stub_collect --blackboxed-module mtf_rz_filter --blackboxed-module mtf_kf --blackboxed-module mtf_track_sel --blackboxed-module mtf_z0_hist --blackboxed-module mtf_out --top event_once_prop -G FREE_TIMER=1 mtf_reset_sync.v mtf_ram_1p.v mtf_ram_1r1w.v mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v mtf_stub_fmt.v mtf_stub_buf.v mtf_ht_array.v mtf_ht_suppress.v mtf_ht_rank.v mtf_ht_window.v mtf_ht_readout.v mtf_ht.v mtf_stub_collect_cand.v mtf_stub_collect.v mtf_rz_seed.v mtf_rz_filter.v mtf_kf_recip.v mtf_kf_view_product.v mtf_kf_view_numerator.v mtf_kf_view_residual.v mtf_kf_view_gain.v mtf_kf_view_state.v mtf_kf_view.v mtf_kf_update.v mtf_kf_prep.v mtf_kf_engine.v mtf_kf.v mtf_track_sel_popcount.v mtf_track_sel_cmp.v mtf_track_sel_rank.v mtf_track_sel.v mtf_z0_hist_peak.v mtf_z0_hist.v mtf_out.v mtf_regs_stat.v mtf_regs.v mtf_top.v link_rx_relock_prop.sv contract_mtf_link_rx.sv contract_mtf_stub_fmt.sv contract_mtf_stub_buf.sv contract_mtf_ht.sv contract_mtf_stub_collect.sv contract_mtf_rz_filter.sv contract_mtf_kf.sv contract_mtf_track_sel.sv contract_mtf_z0_hist.sv contract_mtf_out.sv event_once_prop.sv
hierarchy -top event_once_prop

# Every unit on the event path is replaced by its contract. CTRL and the
# lanes are free, so the slot timer may unlock and relock between resets.
cutpoint -blackbox
proc
async2sync
flatten
opt_clean
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt -full
setundef -undriven -anyseq
setundef -anyseq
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
rtl/mtf_kf_update_func.vh
rtl/mtf_kf_view_product.v
rtl/mtf_kf_view_numerator.v
rtl/mtf_kf_view_residual.v
rtl/mtf_kf_view_gain.v
rtl/mtf_kf_view_state.v
rtl/mtf_kf_view.v
rtl/mtf_kf_update.v
rtl/mtf_kf_prep.v
rtl/mtf_kf_engine.v
rtl/mtf_kf.v
rtl/mtf_track_sel_popcount.v
rtl/mtf_track_sel_cmp.v
rtl/mtf_track_sel_rank.v
rtl/mtf_track_sel.v
rtl/mtf_z0_hist_peak.v
rtl/mtf_z0_hist.v
rtl/mtf_out.v
rtl/mtf_regs_stat.v
rtl/mtf_regs.v
rtl/mtf_top.v
formal/link_rx_relock_prop.sv
formal/contract_mtf_link_rx.sv
formal/contract_mtf_stub_fmt.sv
formal/contract_mtf_stub_buf.sv
formal/contract_mtf_ht.sv
formal/contract_mtf_stub_collect.sv
formal/contract_mtf_rz_filter.sv
formal/contract_mtf_kf.sv
formal/contract_mtf_track_sel.sv
formal/contract_mtf_z0_hist.sv
formal/contract_mtf_out.sv
formal/event_once_prop.sv
