// Martigny-TF track finder and fitter for one phi sector.

module mtf_top (
    clk,
    rst_n,
    presetn,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tlast,
    s_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "mtf_defs.vh"

  localparam integer VTX_WEIGHTS_W = VTX_N_WEIGHT * VTX_WEIGHT_W;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire presetn;
  // lanes
  input wire [N_LANE*LANE_DATA_W-1:0] s_axis_tdata;
  input wire [N_LANE-1:0] s_axis_tvalid;
  input wire [N_LANE-1:0] s_axis_tlast;
  output wire [N_LANE-1:0] s_axis_tready;
  // tracks
  output wire [OUT_DATA_W-1:0] m_axis_tdata;
  output wire [OUT_USER_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // RESETS
  wire dp_sync_n;
  wire reg_sync_n;
  wire dp_rst_n;
  wire frame_rst_n;

  mtf_reset_sync u_dp_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(dp_sync_n)
  );

  mtf_reset_sync u_reg_reset_sync (
      .clk      (clk),
      .rst_in_n (presetn),
      .rst_out_n(reg_sync_n)
  );

  assign dp_rst_n    = dp_sync_n & reg_sync_n;
  assign frame_rst_n = dp_sync_n | reg_sync_n;

  // CONFIGURATION
  wire                          cfg_en;
  wire                          cfg_relock;
  wire [                   2:0] cfg_ht_thresh;
  wire [                   2:0] cfg_min_layers;
  wire [        CHI2_CUT_W-1:0] cfg_chi2_cut;
  wire [           WIN16_W-1:0] cfg_z0_win;
  wire [           WIN16_W-1:0] cfg_cot_win;
  wire [           WIN16_W-1:0] cfg_collect_margin;
  wire [           HT_KR_W-1:0] cfg_ht_kr;
  wire [           HT_KR_W-1:0] cfg_kf_kr;
  wire [      N_GEO_BANK*4-1:0] cfg_bank_owner;
  wire [       N_LAYER*R_W-1:0] cfg_r_nom;
  wire [N_LAYER*BEND_WIN_W-1:0] cfg_bend_win;
  wire [   N_LAYER*WIN16_W-1:0] cfg_z_win;
  wire [     N_LAYER*VAR_W-1:0] cfg_var_phi;
  wire [     N_LAYER*VAR_W-1:0] cfg_var_z;
  wire [   N_PAIR*INV_DR_W-1:0] cfg_inv_dr;
  wire [   N_MS*MS_ENTRY_W-1:0] cfg_ms;
  wire [       VTX_SHIFT_W-1:0] cfg_vtx_bin_shift;
  wire [      VTX_LAYERS_W-1:0] cfg_vtx_min_layers;
  wire [         VTX_WIN_W-1:0] cfg_vtx_win;
  wire [         VTX_SUM_W-1:0] cfg_vtx_min_sum;
  wire [     VTX_WEIGHTS_W-1:0] cfg_vtx_weight;

  wire                          geo_req;
  wire                          geo_we;
  wire [        GEO_ADDR_W-1:0] geo_addr;
  wire [             GEO_W-1:0] geo_wdata;
  wire                          geo_ack;
  wire [             GEO_W-1:0] geo_rdata;

  // LINK_RX TO STUB_FMT, STUB_BUF, REGS
  wire [            N_LANE-1:0] raw_valid;
  wire [ N_LANE*RAW_STUB_W-1:0] raw_stub;
  wire                          raw_start;
  wire [             TAG_W-1:0] raw_tag;
  wire                          close_valid;
  wire [             TAG_W-1:0] close_tag;
  wire [    N_LANE*LSTAT_W-1:0] close_status;
  wire [        EVENT_ID_W-1:0] close_event_id;
  wire [        BUNCH_ID_W-1:0] close_bunch_id;
  wire                          stat_release;
  wire [            N_LANE-1:0] stat_late;
  wire                          slot_locked;

  // STUB_FMT TO STUB_BUF, HT
  wire [            N_LANE-1:0] fs_valid;
  wire [    N_LANE*FSTUB_W-1:0] fs_stub;
  wire                          fs_start;
  wire [             TAG_W-1:0] fs_tag;
  wire [            N_LANE-1:0] fs_drop;

  // STUB_BUF TO HT, COLLECT, OUT
  wire                          good_valid;
  wire [             TAG_W-1:0] good_tag;
  wire [            N_LANE-1:0] good_mask;
  wire                          rec_valid;
  wire [             TAG_W-1:0] rec_tag;
  wire [        EVENT_ID_W-1:0] rec_event_id;
  wire [        BUNCH_ID_W-1:0] rec_bunch_id;
  wire [    N_LANE*LSTAT_W-1:0] rec_status;
  wire [          NSTUBS_W-1:0] rec_n_stubs;
  wire [            CNT8_W-1:0] rec_n_drop;
  wire [            CNT8_W-1:0] rec_n_ovl;
  wire [            N_LANE-1:0] rp_valid;
  wire [    N_LANE*FSTUB_W-1:0] rp_stub;
  wire [            SLOT_W-1:0] rp_slot;
  wire                          rp_start;
  wire [             TAG_W-1:0] rp_tag;

  // HT TO COLLECT
  wire                          cand_valid;
  wire [             TAG_W-1:0] cand_tag;
  wire [           NCAND_W-1:0] cand_count;
  wire                          cand_ovf;
  wire [     N_CAND*CREC_W-1:0] cand_data;

  // COLLECT TO RZ
  wire                          cl_valid;
  wire [             TAG_W-1:0] cl_tag;
  wire [            RANK_W-1:0] cl_rank;
  wire [             COL_W-1:0] cl_col;
  wire [             BIN_W-1:0] cl_bin;
  wire [                   2:0] cl_count;
  wire [           NLIST_W-1:0] cl_nstub;
  wire [            LIST_W-1:0] cl_list;
  wire                          cev_valid;
  wire [             TAG_W-1:0] cev_tag;
  wire [             EVF_W-1:0] cev_flags;
  wire                          stat_list_full_valid;
  wire [                  15:0] stat_list_full_count;

  // RZ TO KF
  wire [            N_COMB-1:0] job_valid;
  wire [      N_COMB*JOB_W-1:0] job_data;
  wire [             TAG_W-1:0] job_tag;
  wire                          jev_valid;
  wire [             TAG_W-1:0] jev_tag;
  wire [             EVF_W-1:0] jev_flags;

  // KF TO TRACK_SEL
  wire [            N_COMB-1:0] res_valid;
  wire [      N_COMB*RES_W-1:0] res_data;
  wire [      N_COMB*TAG_W-1:0] res_tag;
  wire                          kev_valid;
  wire [             TAG_W-1:0] kev_tag;
  wire [             EVF_W-1:0] kev_flags;
  wire [            NFIT_W-1:0] kev_nfit;
  wire [            N_COMB-1:0] stat_fit_drop;
  wire                          stat_sat;

  // TRACK_SEL TO OUT
  wire                          sel_valid;
  wire [             TAG_W-1:0] sel_tag;
  wire [           NCAND_W-1:0] sel_n_tracks;
  wire [             EVF_W-1:0] sel_flags;
  wire                          sel_track_ovf;
  wire                          sel_sat;
  wire [           NCAND_W-1:0] trk_rd_index;
  wire [             RES_W-1:0] trk_rd_data;
  wire                          trk_release;

  // TRACK_SEL TO Z0_HIST
  wire                          vtx_ev;
  wire [             TAG_W-1:0] vtx_ev_tag;
  wire [           NCAND_W-1:0] vtx_ev_n_tracks;
  wire [                   1:0] vtx_trk_valid;
  wire [            2*VT_W-1:0] vtx_trk;

  // Z0_HIST TO OUT
  wire                          vtx_valid;
  wire [             TAG_W-1:0] vtx_tag;
  wire                          vtx_found;
  wire [          VTX_Z0_W-1:0] vtx_z0;
  wire [         VTX_SUM_W-1:0] vtx_sum;
  wire [           N_TRACK-1:0] vtx_mask;

  // OUT TO REGS
  wire                          stat_trunc;
  wire                          stat_evt_drop;
  wire                          stat_abort;
  wire                          stat_track_sent;
  wire                          stat_vtx;

  // UNITS
  mtf_link_rx u_link_rx (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tready (s_axis_tready),
      .cfg_en        (cfg_en),
      .cfg_relock    (cfg_relock),
      .m_raw_valid   (raw_valid),
      .m_raw_stub    (raw_stub),
      .m_raw_start   (raw_start),
      .m_raw_tag     (raw_tag),
      .close_valid   (close_valid),
      .close_tag     (close_tag),
      .close_status  (close_status),
      .close_event_id(close_event_id),
      .close_bunch_id(close_bunch_id),
      .stat_release  (stat_release),
      .stat_late     (stat_late),
      .slot_locked   (slot_locked)
  );

  mtf_stub_fmt u_stub_fmt (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .s_raw_valid   (raw_valid),
      .s_raw_stub    (raw_stub),
      .s_raw_start   (raw_start),
      .s_raw_tag     (raw_tag),
      .cfg_bank_owner(cfg_bank_owner),
      .cfg_bend_win  (cfg_bend_win),
      .cfg_ht_kr     (cfg_ht_kr),
      .geo_req       (geo_req),
      .geo_we        (geo_we),
      .geo_addr      (geo_addr),
      .geo_wdata     (geo_wdata),
      .geo_ack       (geo_ack),
      .geo_rdata     (geo_rdata),
      .m_fs_valid    (fs_valid),
      .m_fs_stub     (fs_stub),
      .m_fs_start    (fs_start),
      .m_fs_tag      (fs_tag),
      .m_fs_drop     (fs_drop)
  );

  mtf_stub_buf u_stub_buf (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .s_fs_valid    (fs_valid),
      .s_fs_stub     (fs_stub),
      .s_fs_start    (fs_start),
      .s_fs_tag      (fs_tag),
      .s_fs_drop     (fs_drop),
      .close_valid   (close_valid),
      .close_tag     (close_tag),
      .close_status  (close_status),
      .close_event_id(close_event_id),
      .close_bunch_id(close_bunch_id),
      .m_good_valid  (good_valid),
      .m_good_tag    (good_tag),
      .m_good_mask   (good_mask),
      .m_rec_valid   (rec_valid),
      .m_rec_tag     (rec_tag),
      .m_rec_event_id(rec_event_id),
      .m_rec_bunch_id(rec_bunch_id),
      .m_rec_status  (rec_status),
      .m_rec_n_stubs (rec_n_stubs),
      .m_rec_n_drop  (rec_n_drop),
      .m_rec_n_ovl   (rec_n_ovl),
      .m_rp_valid    (rp_valid),
      .m_rp_stub     (rp_stub),
      .m_rp_slot     (rp_slot),
      .m_rp_start    (rp_start),
      .m_rp_tag      (rp_tag)
  );

  mtf_ht u_ht (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .s_fs_valid        (fs_valid),
      .s_fs_stub         (fs_stub),
      .s_fs_start        (fs_start),
      .s_fs_tag          (fs_tag),
      .s_good_valid      (good_valid),
      .s_good_tag        (good_tag),
      .s_good_mask       (good_mask),
      .cfg_ht_thresh     (cfg_ht_thresh),
      .cfg_r_nom         (cfg_r_nom),
      .cfg_ht_kr         (cfg_ht_kr),
      .cfg_collect_margin(cfg_collect_margin),
      .m_cand_valid      (cand_valid),
      .m_cand_tag        (cand_tag),
      .m_cand_count      (cand_count),
      .m_cand_ovf        (cand_ovf),
      .m_cand_data       (cand_data)
  );

  mtf_stub_collect u_stub_collect (
      .clk                 (clk),
      .rst_n               (dp_rst_n),
      .s_cand_valid        (cand_valid),
      .s_cand_tag          (cand_tag),
      .s_cand_count        (cand_count),
      .s_cand_ovf          (cand_ovf),
      .s_cand_data         (cand_data),
      .s_rp_valid          (rp_valid),
      .s_rp_stub           (rp_stub),
      .s_rp_slot           (rp_slot),
      .s_rp_start          (rp_start),
      .s_rp_tag            (rp_tag),
      .m_cl_valid          (cl_valid),
      .m_cl_tag            (cl_tag),
      .m_cl_rank           (cl_rank),
      .m_cl_col            (cl_col),
      .m_cl_bin            (cl_bin),
      .m_cl_count          (cl_count),
      .m_cl_nstub          (cl_nstub),
      .m_cl_list           (cl_list),
      .m_cev_valid         (cev_valid),
      .m_cev_tag           (cev_tag),
      .m_cev_flags         (cev_flags),
      .stat_list_full_valid(stat_list_full_valid),
      .stat_list_full_count(stat_list_full_count)
  );

  mtf_rz_filter u_rz_filter (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .s_cl_valid    (cl_valid),
      .s_cl_tag      (cl_tag),
      .s_cl_rank     (cl_rank),
      .s_cl_col      (cl_col),
      .s_cl_bin      (cl_bin),
      .s_cl_count    (cl_count),
      .s_cl_nstub    (cl_nstub),
      .s_cl_list     (cl_list),
      .s_cev_valid   (cev_valid),
      .s_cev_tag     (cev_tag),
      .s_cev_flags   (cev_flags),
      .cfg_r_nom     (cfg_r_nom),
      .cfg_inv_dr    (cfg_inv_dr),
      .cfg_z_win     (cfg_z_win),
      .cfg_z0_win    (cfg_z0_win),
      .cfg_cot_win   (cfg_cot_win),
      .cfg_min_layers(cfg_min_layers),
      .m_job_valid   (job_valid),
      .m_job_data    (job_data),
      .m_job_tag     (job_tag),
      .m_jev_valid   (jev_valid),
      .m_jev_tag     (jev_tag),
      .m_jev_flags   (jev_flags)
  );

  mtf_kf u_kf (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .s_job_valid  (job_valid),
      .s_job_data   (job_data),
      .s_job_tag    (job_tag),
      .s_jev_valid  (jev_valid),
      .s_jev_tag    (jev_tag),
      .s_jev_flags  (jev_flags),
      .cfg_kf_kr    (cfg_kf_kr),
      .cfg_var_phi  (cfg_var_phi),
      .cfg_var_z    (cfg_var_z),
      .cfg_ms       (cfg_ms),
      .m_res_valid  (res_valid),
      .m_res_data   (res_data),
      .m_res_tag    (res_tag),
      .m_kev_valid  (kev_valid),
      .m_kev_tag    (kev_tag),
      .m_kev_flags  (kev_flags),
      .m_kev_nfit   (kev_nfit),
      .stat_fit_drop(stat_fit_drop),
      .stat_sat     (stat_sat)
  );

  mtf_track_sel u_track_sel (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .s_res_valid      (res_valid),
      .s_res_data       (res_data),
      .s_res_tag        (res_tag),
      .s_kev_valid      (kev_valid),
      .s_kev_tag        (kev_tag),
      .s_kev_flags      (kev_flags),
      .s_kev_nfit       (kev_nfit),
      .cfg_chi2_cut     (cfg_chi2_cut),
      .m_sel_valid      (sel_valid),
      .m_sel_tag        (sel_tag),
      .m_sel_n_tracks   (sel_n_tracks),
      .m_sel_flags      (sel_flags),
      .m_sel_track_ovf  (sel_track_ovf),
      .m_sel_sat        (sel_sat),
      .trk_rd_index     (trk_rd_index),
      .trk_rd_data      (trk_rd_data),
      .trk_release      (trk_release),
      .m_vtx_ev         (vtx_ev),
      .m_vtx_ev_tag     (vtx_ev_tag),
      .m_vtx_ev_n_tracks(vtx_ev_n_tracks),
      .m_vtx_trk_valid  (vtx_trk_valid),
      .m_vtx_trk        (vtx_trk)
  );

  mtf_z0_hist u_z0_hist (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .s_vtx_ev          (vtx_ev),
      .s_vtx_ev_tag      (vtx_ev_tag),
      .s_vtx_ev_n_tracks (vtx_ev_n_tracks),
      .s_vtx_trk_valid   (vtx_trk_valid),
      .s_vtx_trk         (vtx_trk),
      .cfg_vtx_bin_shift (cfg_vtx_bin_shift),
      .cfg_vtx_min_layers(cfg_vtx_min_layers),
      .cfg_vtx_win       (cfg_vtx_win),
      .cfg_vtx_min_sum   (cfg_vtx_min_sum),
      .cfg_vtx_weight    (cfg_vtx_weight),
      .m_vtx_valid       (vtx_valid),
      .m_vtx_tag         (vtx_tag),
      .m_vtx_found       (vtx_found),
      .m_vtx_z0          (vtx_z0),
      .m_vtx_sum         (vtx_sum),
      .m_vtx_mask        (vtx_mask)
  );

  mtf_out u_out (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .frame_rst_n    (frame_rst_n),
      .s_rec_valid    (rec_valid),
      .s_rec_tag      (rec_tag),
      .s_rec_event_id (rec_event_id),
      .s_rec_bunch_id (rec_bunch_id),
      .s_rec_status   (rec_status),
      .s_rec_n_stubs  (rec_n_stubs),
      .s_rec_n_drop   (rec_n_drop),
      .s_rec_n_ovl    (rec_n_ovl),
      .s_sel_valid    (sel_valid),
      .s_sel_tag      (sel_tag),
      .s_sel_n_tracks (sel_n_tracks),
      .s_sel_flags    (sel_flags),
      .s_sel_track_ovf(sel_track_ovf),
      .s_sel_sat      (sel_sat),
      .s_vtx_valid    (vtx_valid),
      .s_vtx_tag      (vtx_tag),
      .s_vtx_found    (vtx_found),
      .s_vtx_z0       (vtx_z0),
      .s_vtx_sum      (vtx_sum),
      .s_vtx_mask     (vtx_mask),
      .trk_rd_index   (trk_rd_index),
      .trk_rd_data    (trk_rd_data),
      .trk_release    (trk_release),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .stat_trunc     (stat_trunc),
      .stat_evt_drop  (stat_evt_drop),
      .stat_abort     (stat_abort),
      .stat_track_sent(stat_track_sent),
      .stat_vtx       (stat_vtx)
  );

  mtf_regs u_regs (
      .clk                 (clk),
      .presetn             (reg_sync_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .cfg_en              (cfg_en),
      .cfg_relock          (cfg_relock),
      .cfg_ht_thresh       (cfg_ht_thresh),
      .cfg_min_layers      (cfg_min_layers),
      .cfg_chi2_cut        (cfg_chi2_cut),
      .cfg_z0_win          (cfg_z0_win),
      .cfg_cot_win         (cfg_cot_win),
      .cfg_collect_margin  (cfg_collect_margin),
      .cfg_ht_kr           (cfg_ht_kr),
      .cfg_kf_kr           (cfg_kf_kr),
      .cfg_bank_owner      (cfg_bank_owner),
      .cfg_r_nom           (cfg_r_nom),
      .cfg_bend_win        (cfg_bend_win),
      .cfg_z_win           (cfg_z_win),
      .cfg_var_phi         (cfg_var_phi),
      .cfg_var_z           (cfg_var_z),
      .cfg_inv_dr          (cfg_inv_dr),
      .cfg_ms              (cfg_ms),
      .cfg_vtx_bin_shift   (cfg_vtx_bin_shift),
      .cfg_vtx_min_layers  (cfg_vtx_min_layers),
      .cfg_vtx_win         (cfg_vtx_win),
      .cfg_vtx_min_sum     (cfg_vtx_min_sum),
      .cfg_vtx_weight      (cfg_vtx_weight),
      .geo_req             (geo_req),
      .geo_we              (geo_we),
      .geo_addr            (geo_addr),
      .geo_wdata           (geo_wdata),
      .geo_ack             (geo_ack),
      .geo_rdata           (geo_rdata),
      .stat_release        (stat_release),
      .stat_late           (stat_late),
      .slot_locked         (slot_locked),
      .close_valid         (close_valid),
      .close_tag           (close_tag),
      .close_status        (close_status),
      .stat_stub_drop      (fs_drop),
      .stat_cand_ovf       (cand_valid & cand_ovf),
      .stat_list_full_valid(stat_list_full_valid),
      .stat_list_full_count(stat_list_full_count),
      .stat_fit_drop       (stat_fit_drop),
      .stat_sat            (stat_sat),
      .stat_track_ovf      (sel_valid & sel_track_ovf),
      .stat_trunc          (stat_trunc),
      .stat_evt_drop       (stat_evt_drop),
      .stat_abort          (stat_abort),
      .stat_track_sent     (stat_track_sent),
      .stat_vtx            (stat_vtx)
  );

endmodule
