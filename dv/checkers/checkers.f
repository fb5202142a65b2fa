+incdir+rtl
dv/checkers/mtf_stub_collect_chk.sv
dv/checkers/mtf_rz_filter_chk.sv
dv/checkers/mtf_ht_chk.sv
dv/checkers/mtf_track_sel_chk.sv
dv/checkers/mtf_out_chk.sv
dv/checkers/mtf_regs_chk.sv
dv/checkers/mtf_regs_stat_chk.sv
dv/checkers/mtf_kf_chk.sv
dv/checkers/mtf_kf_cov_chk.sv
dv/checkers/mtf_kf_clamp_chk.sv
dv/checkers/mtf_link_rx_chk.sv
dv/checkers/mtf_stub_fmt_chk.sv
dv/checkers/mtf_stub_buf_chk.sv
dv/checkers/mtf_ram_1r1w_chk.sv
dv/checkers/mtf_formal_props.sv
dv/checkers/mtf_cover_chk.sv
dv/checkers/mtf_link_cover_chk.sv
dv/checkers/mtf_event_front_chk.sv
formal/contract_mtf_stub_collect.sv
formal/contract_mtf_rz_filter.sv
formal/contract_mtf_kf.sv
formal/contract_mtf_track_sel.sv
formal/contract_mtf_out.sv
dv/checkers/mtf_event_back_chk.sv
formal/contract_mtf_z0_hist.sv
dv/checkers/mtf_z0_hist_chk.sv
