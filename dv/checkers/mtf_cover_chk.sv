// Cover points of the test plan's corner cases, bound into mtf_top.

module mtf_cover_chk #(
    parameter int LANES = 12
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic dp_rst_n,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic [127:0] m_axis_tdata,
    input logic [1:0] m_axis_tuser,
    input logic frame_open,
    input logic close_valid,
    input logic [3*LANES-1:0] close_status,
    input logic [LANES-1:0] stat_late,
    input logic rec_valid,
    input logic [7:0] rec_n_ovl,
    input logic [LANES-1:0] fs_drop,
    input logic cand_valid,
    input logic [4:0] cand_count,
    input logic cand_ovf,
    input logic stat_list_full_valid,
    input logic [15:0] stat_list_full_count,
    input logic [1:0] res_valid,
    input logic [255:0] res_data,
    input logic sel_valid,
    input logic sel_track_ovf,
    input logic stat_trunc,
    input logic stat_evt_drop,
    input logic stat_abort,
    input logic cfg_en,
    input logic cfg_relock,
    input logic slot_locked
);

  `include "mtf_defs.vh"

`ifdef MTF_WIDE
  localparam integer QPT_COLUMN = 1024;  // track q/pT LSBs per HT column
`else
  localparam integer QPT_COLUMN = 2048;
`endif
  localparam integer OWN_LIMIT = (SECTOR_BINS / 2) << PHI_BIN_SHIFT;
  localparam integer EDGE_LIMIT = (SECTOR_BINS / 2 - 1) << PHI_BIN_SHIFT;

  // SENT TRACK FIELDS
  wire track_sent = m_axis_tvalid && m_axis_tready && m_axis_tuser == OBEAT_TRACK;
  int  track_qpt;
  int  track_phi0;

  always_comb begin
    track_qpt  = int'(signed'(m_axis_tdata[TRK_QPT_LSB+:TRK_QPT_W]));
    track_phi0 = int'(signed'(m_axis_tdata[TRK_PHI0_LSB+:TRK_PHI0_W]));
  end

  // FITTED TRACKS OUTSIDE THE OWNED RANGE
  logic fit_not_owned;

  always_comb begin
    fit_not_owned = 1'b0;
    for (int c = 0; c < N_COMB; c++) begin
      int phi0;
      phi0 = int'(signed'(res_data[c*RES_W+TRK_PHI0_LSB+:TRK_PHI0_W]));
      if (res_valid[c] && (phi0 >= OWN_LIMIT || phi0 < -OWN_LIMIT)) fit_not_owned = 1'b1;
    end
  end

  // LANE STATUS AT EVENT CLOSE
  logic [7:0] status_seen;

  always_comb begin
    status_seen = '0;
    for (int l = 0; l < N_LANE; l++) status_seen[close_status[l*LSTAT_W+:LSTAT_W]] = 1'b1;
  end

  // EVENTS IN FLIGHT
  // Closed by the lane receiver and neither finished on the port nor dropped.
  // The count restarts with the datapath reset.
  int  in_flight;
  wire frame_end = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(close_valid) - int'(frame_end && in_flight > 0)
          - int'(stat_evt_drop && in_flight > 0);
    end
  end

  wire busy = in_flight != 0 || m_axis_tvalid;

  // CORNER CASES OF THE REQUIREMENTS
  c_phi_edge_crossed :
  cover property (@(posedge clk) disable iff (!dp_rst_n) fit_not_owned);
  c_phi_edge_kept :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
    track_sent && (track_phi0 >= EDGE_LIMIT || track_phi0 < -EDGE_LIMIT));
  c_qpt_near_zero :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
    track_sent && track_qpt > -QPT_COLUMN && track_qpt < QPT_COLUMN);
  c_qpt_array_edge :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
    track_sent && (track_qpt >= (N_COL / 2 - 1) * QPT_COLUMN
                   || track_qpt <= -(N_COL / 2 - 1) * QPT_COLUMN));
  c_overlap_stub :
  cover property (@(posedge clk) disable iff (!dp_rst_n) rec_valid && rec_n_ovl != 0);
  c_cand_cap_full :
  cover property (@(posedge clk) disable iff (!dp_rst_n) cand_valid && cand_count == 5'(N_CAND));
  c_cand_overflow :
  cover property (@(posedge clk) disable iff (!dp_rst_n) cand_valid && cand_ovf);

  // LANE ERRORS
  c_lane_missing :
  cover property (@(posedge clk) disable iff (!dp_rst_n) close_valid && status_seen[LSTAT_MISSING]);
  c_lane_mismatch :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
    close_valid && status_seen[LSTAT_MISMATCH]);
  c_lane_crc :
  cover property (@(posedge clk) disable iff (!dp_rst_n) close_valid && status_seen[LSTAT_CRC]);
  c_lane_protocol :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
    close_valid && status_seen[LSTAT_PROTOCOL]);
  c_lane_overlong :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
    close_valid && status_seen[LSTAT_OVERLONG]);
  c_lane_truncated :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
    close_valid && status_seen[LSTAT_TRUNCATED]);
  c_lane_late :
  cover property (@(posedge clk) disable iff (!dp_rst_n) stat_late != 0);
  c_stub_dropped :
  cover property (@(posedge clk) disable iff (!dp_rst_n) fs_drop != 0);

  // CAPS AND BACK-PRESSURE
  c_list_full :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
    stat_list_full_valid && stat_list_full_count != 0);
  c_track_cap :
  cover property (@(posedge clk) disable iff (!dp_rst_n) sel_valid && sel_track_ovf);
  c_truncated_frame :
  cover property (@(posedge clk) disable iff (!dp_rst_n) stat_trunc);
  c_record_overflow :
  cover property (@(posedge clk) disable iff (!dp_rst_n) stat_evt_drop);
  c_relock :
  cover property (@(posedge clk) disable iff (!dp_rst_n) cfg_en && cfg_relock && slot_locked);

  // RESETS IN MID-TRAFFIC
  c_reset_datapath :
  cover property (@(posedge clk) $fell(rst_n) && presetn && busy);
  c_reset_registers :
  cover property (@(posedge clk) $fell(presetn) && rst_n && busy);
  c_reset_both :
  cover property (@(posedge clk) $fell(rst_n) && $fell(presetn) && busy);
  c_reset_open_frame :
  cover property (@(posedge clk) $fell(rst_n) && frame_open);
  c_abort_trailer :
  cover property (@(posedge clk) disable iff (!dp_rst_n) stat_abort);

endmodule

bind mtf_top mtf_cover_chk #(
    .LANES(N_LANE)
) u_mtf_cover_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .presetn             (presetn),
    .dp_rst_n            (dp_rst_n),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .m_axis_tlast        (m_axis_tlast),
    .m_axis_tdata        (m_axis_tdata),
    .m_axis_tuser        (m_axis_tuser),
    .frame_open          (u_out.frame_open_reg),
    .close_valid         (close_valid),
    .close_status        (close_status),
    .stat_late           (stat_late),
    .rec_valid           (rec_valid),
    .rec_n_ovl           (rec_n_ovl),
    .fs_drop             (fs_drop),
    .cand_valid          (cand_valid),
    .cand_count          (cand_count),
    .cand_ovf            (cand_ovf),
    .stat_list_full_valid(stat_list_full_valid),
    .stat_list_full_count(stat_list_full_count),
    .res_valid           (res_valid),
    .res_data            (res_data),
    .sel_valid           (sel_valid),
    .sel_track_ovf       (sel_track_ovf),
    .stat_trunc          (stat_trunc),
    .stat_evt_drop       (stat_evt_drop),
    .stat_abort          (stat_abort),
    .cfg_en              (cfg_en),
    .cfg_relock          (cfg_relock),
    .slot_locked         (slot_locked)
);
