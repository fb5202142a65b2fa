// Bound assertions of mtf_track_sel: track set ownership, queues, result timing, tag order and the vertex feed.

module mtf_track_sel_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] s_res_valid,
    input logic [7:0] s_res_tag,
    input logic s_kev_valid,
    input logic [3:0] s_kev_tag,
    input logic m_sel_valid,
    input logic [3:0] m_sel_tag,
    input logic [4:0] m_sel_n_tracks,
    input logic m_sel_track_ovf,
    input logic trk_release,
    input logic [4:0] trk_rd_index,
    input logic [127:0] trk_rd_data,
    input logic m_vtx_ev,
    input logic [3:0] m_vtx_ev_tag,
    input logic [4:0] m_vtx_ev_n_tracks,
    input logic [1:0] m_vtx_trk_valid,
    input logic [79:0] m_vtx_trk,
    // internal
    input logic [2:0] set_busy,
    input logic ev_valid,
    input logic [3:0] ev_tag,
    input logic claim_ev,
    input logic [1:0] ev_set,
    input logic release_real,
    input logic [1:0] send_set,
    input logic sendq_empty,
    input logic [2:0] sendq_wr,
    input logic [2:0] sendq_rd,
    input logic head_real,
    input logic evq_full,
    input logic issue,
    input logic [1:0] wr_valid,
    input logic [1:0] k_valid,
    input logic [3:0] k_tag0,
    input logic [3:0] k_tag1,
    input logic cmp_done,
    input logic [5:0] done_count,
    input logic [5:0] ev_nfit,
    input logic vtx_run,
    input logic vtx_look,
    input logic vtx_real,
    input logic [1:0] vtx_set,
    input logic send_real
);

  `include "mtf_defs.vh"

  localparam integer SEL_DELAY = T_SEL_DONE - T_FIT_DEADLINE;

  // TRACK SET OWNERSHIP
  a_claim_ev_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_ev |-> !set_busy[ev_set]);
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) release_real |-> set_busy[send_set]);
  a_release_queued :
  assert property (@(posedge clk) disable iff (!rst_n) trk_release |-> !sendq_empty);

  // A set is never written while out reads it
  a_write_not_send0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid[0] && !sendq_empty && head_real |-> ev_set != send_set);
  a_write_not_send1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid[1] && !sendq_empty && head_real |-> ev_set != send_set);

  // QUEUES
  a_evq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_kev_valid |-> !evq_full);
  a_sendq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (sendq_wr ^ sendq_rd) != 3'b100);

  // Every fit belongs to the event being collected, which ends by its count.
  // A fit of another event while one is collected is left to
  // a_no_handoff_write, so that each fault fails one assertion.
  a_no_stray0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    k_valid[0] && !(ev_valid && k_tag0 != ev_tag) |-> wr_valid[0]);
  a_no_stray1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    k_valid[1] && !(ev_valid && k_tag1 != ev_tag) |-> wr_valid[1]);
  a_complete_by_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_done |-> done_count == ev_nfit);

  // Interface rule of the Kalman unit: a fit is compared in the cycle after it
  // arrives, and the event being collected then must be its own. A fit of the
  // next event that comes before the current one is done would be lost.
  a_no_handoff_write :
  assert property (@(posedge clk) disable iff (!rst_n) |s_res_valid |=> !ev_valid || ((!$past(
      s_res_valid[0]
  ) || $past(
      s_res_tag[3:0]
  ) == ev_tag) && (!$past(
      s_res_valid[1]
  ) || $past(
      s_res_tag[7:4]
  ) == ev_tag)));

  // RESULT
  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_sel_valid |-> int'(m_sel_n_tracks) <= N_TRACK &&
      (!m_sel_track_ovf || int'(m_sel_n_tracks) == N_TRACK));

  // VERTEX FEED
  // The marker comes with the selection result of its event, and the tracks
  // follow two a cycle in sent order for N_TRACK / 2 cycles. A lane is valid
  // exactly below the event's track count and carries zeros otherwise.
  localparam integer VTX_STEPS = N_TRACK / 2;

  a_vtx_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_vtx_ev == m_sel_valid &&
      (!m_vtx_ev || (m_vtx_ev_tag == m_sel_tag && m_vtx_ev_n_tracks == m_sel_n_tracks)));
  a_vtx_one_feed :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !vtx_run);
  // The set read by the feed is complete and no fit is written into it
  a_vtx_set_stable0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    vtx_look && vtx_real && wr_valid[0] |-> ev_set != vtx_set);
  a_vtx_set_stable1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    vtx_look && vtx_real && wr_valid[1] |-> ev_set != vtx_set);

  int vtx_step;  // cycles since the marker, -1 outside a feed
  logic [4:0] vtx_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      vtx_step <= -1;
    end else begin
      if (m_vtx_ev) begin
        vtx_step  <= 0;
        vtx_count <= m_vtx_ev_n_tracks;
      end else if (vtx_step >= 0 && vtx_step < VTX_STEPS) begin
        vtx_step <= vtx_step + 1;
      end else begin
        vtx_step <= -1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        logic [VT_W-1:0] word;
        int index;
        word  = m_vtx_trk[lane*VT_W+:VT_W];
        index = 2 * vtx_step + lane;
        if (vtx_step >= 0 && vtx_step < VTX_STEPS && !m_vtx_ev) begin
          a_vtx_valid :
          assert (m_vtx_trk_valid[lane] == (index < int'(vtx_count)))
          else
            $error(
                "vertex lane %0d valid %0b at index %0d of %0d",
                lane,
                m_vtx_trk_valid[lane],
                index,
                vtx_count
            );
          a_vtx_index :
          assert (!m_vtx_trk_valid[lane] || int'(word[VT_INDEX_LSB+:NCAND_W]) == index);
        end else begin
          a_vtx_idle : assert (!m_vtx_trk_valid[lane]);
        end
        a_vtx_zero : assert (m_vtx_trk_valid[lane] || word == '0);
      end
    end
  end

  // Every vertex track against the beat that out reads at its index. The
  // words of each event wait in send order until out releases its set.
  localparam int RING = 4;  // events from the marker to the release
  localparam int INDEX_W = $clog2(N_TRACK);

  logic [VT_W-1:0] vtx_word[RING][N_TRACK];
  logic [N_TRACK-1:0] vtx_seen[RING];
  int unsigned ring_wr;
  int unsigned ring_rd;
  logic read_check_reg;
  logic [VT_W-1:0] read_word_reg;
  logic [INDEX_W-1:0] read_index;

  assign read_index = trk_rd_index[INDEX_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_wr <= 0;
      ring_rd <= 0;
      read_check_reg <= 1'b0;
    end else begin
      int slot;
      read_check_reg <= send_real && ring_wr != ring_rd && int'(trk_rd_index) < N_TRACK &&
          vtx_seen[ring_rd%RING][read_index];
      read_word_reg <= vtx_word[ring_rd%RING][read_index];
      if (read_check_reg) begin
        logic [TRK_QPT_W-1:0] qpt;
        qpt = trk_rd_data[TRK_QPT_LSB+:TRK_QPT_W];
        a_vtx_z0 : assert (read_word_reg[VT_Z0_LSB+:TRK_Z0_W] == trk_rd_data[TRK_Z0_LSB+:TRK_Z0_W]);
        a_vtx_qpt :
        assert (read_word_reg[VT_QPT_LSB+:TRK_QPT_W] == (qpt[TRK_QPT_W-1] ? -qpt : qpt));
        a_vtx_layers :
        assert (int'(read_word_reg[VT_LAYERS_LSB+:VTX_LAYERS_W]) == $countones(
            trk_rd_data[TRK_MASK_LSB+:TRK_REF_LSB-TRK_MASK_LSB]
        ));
        a_vtx_sat : assert (read_word_reg[VT_SAT_BIT] == trk_rd_data[TRK_SAT_BIT]);
      end
      if (m_vtx_ev) begin
        a_vtx_ring : assert (ring_wr - ring_rd < RING);
        vtx_seen[ring_wr%RING] <= '0;
        ring_wr <= ring_wr + 1;
      end
      slot = (ring_wr + RING - 1) % RING;
      for (int lane = 0; lane < 2; lane++) begin
        int index;
        index = int'(m_vtx_trk[lane*VT_W+VT_INDEX_LSB+:NCAND_W]);
        if (m_vtx_trk_valid[lane] && !m_vtx_ev && index < N_TRACK) begin
          vtx_word[slot][index] <= m_vtx_trk[lane*VT_W+:VT_W];
          vtx_seen[slot][index] <= 1'b1;
        end
      end
      if (trk_release && !sendq_empty && ring_wr != ring_rd) ring_rd <= ring_rd + 1;
    end
  end

  // Schedule and tag order: each result leaves SEL_DELAY cycles after its
  // marker, with the marker's tag, and tags count up by one.
  int unsigned cycle;
  int unsigned marker_cycle[$];
  logic [3:0] marker_tag[$];
  logic have_tag;
  logic [3:0] last_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      marker_cycle.delete();
      marker_tag.delete();
      have_tag <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (s_kev_valid) begin
        marker_cycle.push_back(cycle);
        marker_tag.push_back(s_kev_tag);
      end
      if (m_sel_valid) begin
        a_result_has_marker : assert (marker_cycle.size() > 0);
        if (marker_cycle.size() > 0) begin
          a_result_offset :
          assert (cycle == marker_cycle[0] + SEL_DELAY)
          else $error("selection result %0d cycles after its marker", cycle - marker_cycle[0]);
          a_result_tag : assert (m_sel_tag == marker_tag[0]);
          void'(marker_cycle.pop_front());
          void'(marker_tag.pop_front());
        end
        a_tag_order : assert (!have_tag || m_sel_tag == last_tag + 4'd1);
        have_tag <= 1'b1;
        last_tag <= m_sel_tag;
      end
    end
  end

endmodule

bind mtf_track_sel mtf_track_sel_chk u_mtf_track_sel_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_res_valid      (s_res_valid),
    .s_res_tag        (s_res_tag),
    .s_kev_valid      (s_kev_valid),
    .s_kev_tag        (s_kev_tag),
    .m_sel_valid      (m_sel_valid),
    .m_sel_tag        (m_sel_tag),
    .m_sel_n_tracks   (m_sel_n_tracks),
    .m_sel_track_ovf  (m_sel_track_ovf),
    .trk_release      (trk_release),
    .set_busy         (set_busy_reg),
    .ev_valid         (ev_valid),
    .ev_tag           (evq_tag_reg[col]),
    .claim_ev         (claim_ev),
    .ev_set           (ev_set),
    .release_real     (release_real),
    .send_set         (send_set),
    .sendq_empty      (sendq_empty),
    .sendq_wr         (sendq_wr_reg),
    .sendq_rd         (sendq_rd_reg),
    .head_real        (sendq_real_reg[sendq_head]),
    .evq_full         (evq_full),
    .issue            (issue),
    .wr_valid         (wr_valid),
    .k_valid          (u_cmp.k_valid_reg),
    .k_tag0           (u_cmp.k_tag_reg[0]),
    .k_tag1           (u_cmp.k_tag_reg[1]),
    .cmp_done         (cmp_done),
    .done_count       (cmp_done_count),
    .ev_nfit          (evq_nfit_reg[col]),
    .trk_rd_index     (trk_rd_index),
    .trk_rd_data      (trk_rd_data),
    .m_vtx_ev         (m_vtx_ev),
    .m_vtx_ev_tag     (m_vtx_ev_tag),
    .m_vtx_ev_n_tracks(m_vtx_ev_n_tracks),
    .m_vtx_trk_valid  (m_vtx_trk_valid),
    .m_vtx_trk        (m_vtx_trk),
    .vtx_run          (vtx_run_reg),
    .vtx_look         (vtx_look),
    .vtx_real         (vtx_real),
    .vtx_set          (vtx_set),
    .send_real        (send_real)
);
