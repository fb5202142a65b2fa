[tasks]
frame
tags
order
tracked
grid

[options]
frame: mode prove
tags: mode prove
tags: depth 3
order: mode bmc
order: depth 300
grid: mode bmc
grid: depth 300
tracked: mode bmc
tracked: depth 300

[engines]
frame: abc scorr; dc2; pdr
tags: smtbmc yices
order: abc scorr; dc2; bmc3
grid: abc scorr; dc2; bmc3
tracked: abc scorr; dc2; bmc3

[script]
read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_kf_update --blackboxed-module mtf_ram_1p --blackboxed-module mtf_rz_seed --blackboxed-module mtf_kf_recip --top event_once_prop mtf_reset_sync.v mtf_ram_1p.v mtf_ram_1r1w.v mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v mtf_stub_fmt.v mtf_stub_buf.v mtf_ht_array.v mtf_ht_suppress.v mtf_ht_rank.v mtf_ht_window.v mtf_ht_readout.v mtf_ht.v mtf_stub_collect_cand.v mtf_stub_collect.v mtf_rz_seed.v mtf_rz_filter.v mtf_kf_recip.v mtf_kf_view_product.v mtf_kf_view_numerator.v mtf_kf_view_residual.v mtf_kf_view_gain.v mtf_kf_view_state.v mtf_kf_view.v mtf_kf_update.v mtf_kf_prep.v mtf_kf_engine.v mtf_kf.v mtf_track_sel_popcount.v mtf_track_sel_cmp.v mtf_track_sel_rank.v mtf_track_sel.v mtf_out.v mtf_regs_stat.v mtf_regs.v mtf_top.v event_once_prop.sv
hierarchy -top event_once_prop

# Stub words after link_rx and stub_fmt
cutpoint w:u_dut.u_link_rx.g_lane[*].u_lane.raw_stub_reg
cutpoint w:u_dut.u_stub_fmt.fs_stub_reg

# Replayed stubs and the record fields that are not in the properties
cutpoint w:u_dut.u_stub_buf.g_lane[*].u_ram.g_flops.rdata_reg
cutpoint w:u_dut.u_stub_buf.rec_status_reg
cutpoint w:u_dut.u_stub_buf.rec_n_stubs_reg
cutpoint w:u_dut.u_stub_buf.rec_n_drop_reg
cutpoint w:u_dut.u_stub_buf.rec_n_ovl_reg
cutpoint w:u_dut.u_out.rec_status_reg

# Hough cells handed to the ranking store
cutpoint w:u_dut.u_ht.u_readout.pick_kept_reg
cutpoint w:u_dut.u_ht.u_readout.pick_odd_reg
cutpoint w:u_dut.u_ht.u_readout.pick_count_reg

# Candidate records, matches and lists
cutpoint w:u_dut.u_stub_collect.g_cand[*].u_cand.record_reg
cutpoint w:u_dut.u_stub_collect.g_cand[*].u_cand.match_next
cutpoint w:u_dut.u_stub_collect.g_cand[*].u_cand.g_layer[*].g_entry[*].stub_reg
cutpoint w:u_dut.u_stub_collect.stream_reg

# Seed choice and fit jobs
cutpoint w:u_dut.u_rz_filter.g_comb[*].chosen
cutpoint w:u_dut.u_rz_filter.job_data_reg
cutpoint w:u_dut.u_kf.pend_job_reg

# Fitted tracks and the selection keys and comparisons
cutpoint w:u_dut.u_kf.res_data_reg
cutpoint w:u_dut.u_track_sel.u_cmp.k_data_reg
cutpoint w:u_dut.u_track_sel.u_cmp.k_aqpt_reg
cutpoint w:u_dut.u_track_sel.u_cmp.k_chi_reg
cutpoint w:u_dut.u_track_sel.u_cmp.k_nl_reg
cutpoint w:u_dut.u_track_sel.u_cmp.k_pass_reg
cutpoint w:u_dut.u_track_sel.u_cmp.k_own_reg
cutpoint w:u_dut.u_track_sel.u_cmp.dup0
cutpoint w:u_dut.u_track_sel.u_cmp.dup1
cutpoint w:u_dut.u_track_sel.u_cmp.win0
cutpoint w:u_dut.u_track_sel.u_cmp.win1
cutpoint w:u_dut.u_track_sel.u_cmp.less0
cutpoint w:u_dut.u_track_sel.u_cmp.less1
cutpoint w:u_dut.u_track_sel.u_cmp.pair_dup
cutpoint w:u_dut.u_track_sel.u_cmp.pair_win0
cutpoint w:u_dut.u_track_sel.u_cmp.pair_less
cutpoint w:u_dut.u_out.trk_rd_data

cutpoint -blackbox
proc
async2sync
flatten
opt_clean
opt_expr -mux_undef

# Assertions of the task
frame: select -set keep n:track_in_frame n:trailer_in_frame n:trailer_last n:trailer_count n:header_closes_frame
tags: select -set keep n:trailer_tag_matches n:header_track_cap n:inv_*
order: select -set keep n:header_in_order
grid: select -set keep n:header_on_grid n:frame_no_gap
tracked: select -set keep n:header_not_early n:header_on_time n:tracks_follow n:trailer_follows
frame: select -assert-count 5 t:$assert @keep %i
tags: select -assert-count 15 t:$assert @keep %i
order: select -assert-count 1 t:$assert @keep %i
grid: select -assert-count 2 t:$assert @keep %i
tracked: select -assert-count 4 t:$assert @keep %i
delete t:$assert @keep %d
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean
techmap
opt_clean
setundef -undriven -anyseq
splitnets -driver
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_kf_recip_table.vh
rtl/mtf_kf_update_func.vh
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
rtl/mtf_out.v
rtl/mtf_regs_stat.v
rtl/mtf_regs.v
rtl/mtf_top.v
formal/event_once_prop.sv
