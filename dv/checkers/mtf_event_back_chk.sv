// Event-marker contracts of the back-half units, bound into every simulation.

// The contracts in formal/ are concurrent properties already. They are bound
// here as in the unit proofs, and the simulator checks the assumed input
// properties as well as the asserted outputs.

bind mtf_stub_collect mtf_stub_collect_contract #(
    .UNIT_PROOF(1'b1)
) u_mtf_stub_collect_contract (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_cand_valid(s_cand_valid),
    .s_cand_tag  (s_cand_tag),
    .s_cand_count(s_cand_count),
    .s_cand_ovf  (s_cand_ovf),
    .s_rp_start  (s_rp_start),
    .s_rp_tag    (s_rp_tag),
    .m_cl_valid  (m_cl_valid),
    .m_cl_tag    (m_cl_tag),
    .m_cl_rank   (m_cl_rank),
    .m_cev_valid (m_cev_valid),
    .m_cev_tag   (m_cev_tag),
    .m_cev_flags (m_cev_flags)
);

bind mtf_rz_filter mtf_rz_filter_contract #(
    .UNIT_PROOF(1'b1)
) u_mtf_rz_filter_contract (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_cl_valid (s_cl_valid),
    .s_cl_tag   (s_cl_tag),
    .s_cl_rank  (s_cl_rank),
    .s_cev_valid(s_cev_valid),
    .s_cev_tag  (s_cev_tag),
    .s_cev_flags(s_cev_flags),
    .m_job_valid(m_job_valid),
    .m_job_data (m_job_data),
    .m_job_tag  (m_job_tag),
    .m_jev_valid(m_jev_valid),
    .m_jev_tag  (m_jev_tag),
    .m_jev_flags(m_jev_flags)
);

bind mtf_kf mtf_kf_contract #(
    .UNIT_PROOF(1'b1)
) u_mtf_kf_contract (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_job_valid(s_job_valid),
    .s_job_tag  (s_job_tag),
    .s_jev_valid(s_jev_valid),
    .s_jev_tag  (s_jev_tag),
    .s_jev_flags(s_jev_flags),
    .m_kev_valid(m_kev_valid),
    .m_kev_tag  (m_kev_tag),
    .m_kev_flags(m_kev_flags),
    .m_kev_nfit (m_kev_nfit)
);

bind mtf_track_sel mtf_track_sel_contract #(
    .UNIT_PROOF(1'b1)
) u_mtf_track_sel_contract (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_kev_valid      (s_kev_valid),
    .s_kev_tag        (s_kev_tag),
    .s_kev_flags      (s_kev_flags),
    .s_kev_nfit       (s_kev_nfit),
    .m_sel_valid      (m_sel_valid),
    .m_sel_tag        (m_sel_tag),
    .m_sel_n_tracks   (m_sel_n_tracks),
    .m_sel_flags      (m_sel_flags),
    .m_vtx_ev         (m_vtx_ev),
    .m_vtx_ev_tag     (m_vtx_ev_tag),
    .m_vtx_ev_n_tracks(m_vtx_ev_n_tracks)
);

bind mtf_out mtf_out_contract #(
    .UNIT_PROOF(1'b1)
) u_mtf_out_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .frame_rst_n   (frame_rst_n),
    .s_rec_valid   (s_rec_valid),
    .s_rec_tag     (s_rec_tag),
    .s_rec_event_id(s_rec_event_id),
    .s_rec_bunch_id(s_rec_bunch_id),
    .s_sel_valid   (s_sel_valid),
    .s_sel_tag     (s_sel_tag),
    .s_sel_n_tracks(s_sel_n_tracks),
    .s_vtx_valid   (s_vtx_valid),
    .s_vtx_tag     (s_vtx_tag),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready)
);
