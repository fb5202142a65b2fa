// Bound assertions of mtf_track_sel: track set ownership, queues, result timing and tag order.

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
    input logic [5:0] ev_nfit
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
  assert property (@(posedge clk) disable iff (!rst_n)
    |s_res_valid |=> !ev_valid ||
      ((!$past(s_res_valid[0]) || $past(s_res_tag[3:0]) == ev_tag) &&
       (!$past(s_res_valid[1]) || $past(s_res_tag[7:4]) == ev_tag)));

  // RESULT
  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_sel_valid |-> int'(m_sel_n_tracks) <= N_TRACK &&
      (!m_sel_track_ovf || int'(m_sel_n_tracks) == N_TRACK));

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
    .clk            (clk),
    .rst_n          (rst_n),
    .s_res_valid    (s_res_valid),
    .s_res_tag      (s_res_tag),
    .s_kev_valid    (s_kev_valid),
    .s_kev_tag      (s_kev_tag),
    .m_sel_valid    (m_sel_valid),
    .m_sel_tag      (m_sel_tag),
    .m_sel_n_tracks (m_sel_n_tracks),
    .m_sel_track_ovf(m_sel_track_ovf),
    .trk_release    (trk_release),
    .set_busy       (set_busy_reg),
    .ev_valid       (ev_valid),
    .ev_tag         (evq_tag_reg[col]),
    .claim_ev       (claim_ev),
    .ev_set         (ev_set),
    .release_real   (release_real),
    .send_set       (send_set),
    .sendq_empty    (sendq_empty),
    .sendq_wr       (sendq_wr_reg),
    .sendq_rd       (sendq_rd_reg),
    .head_real      (sendq_real_reg[sendq_head]),
    .evq_full       (evq_full),
    .issue          (issue),
    .wr_valid       (wr_valid),
    .k_valid        (u_cmp.k_valid_reg),
    .k_tag0         (u_cmp.k_tag_reg[0]),
    .k_tag1         (u_cmp.k_tag_reg[1]),
    .cmp_done       (cmp_done),
    .done_count     (cmp_done_count),
    .ev_nfit        (evq_nfit_reg[col])
);
