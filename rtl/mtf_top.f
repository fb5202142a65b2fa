// top: mtf_top
+incdir+rtl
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
rtl/mtf_z0_hist_peak.v
rtl/mtf_z0_hist.v
rtl/mtf_out.v
rtl/mtf_regs_stat.v
rtl/mtf_regs.v
rtl/mtf_top.v
