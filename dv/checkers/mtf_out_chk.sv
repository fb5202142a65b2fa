// Bound assertions of mtf_out: AXI4-Stream master rules, framing, queues, header and trailer timing, vertex records and tag order.

module mtf_out_chk (
    input logic clk,
    input logic rst_n,
    input logic frame_rst_n,
    input logic [127:0] m_axis_tdata,
    input logic [1:0] m_axis_tuser,
    input logic m_axis_tlast,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic s_rec_valid,
    input logic s_sel_valid,
    input logic [3:0] s_rec_tag,
    input logic s_vtx_valid,
    input logic [3:0] s_vtx_tag,
    input logic stat_vtx,
    // internal
    input logic store,
    input logic dueq_full,
    input logic tokq_full,
    input logic pf_push,
    input logic pf_pop,
    input logic [1:0] pf_count,
    input logic read_pending,
    input logic load_header,
    input logic head_sel_done,
    input logic arrive,
    input logic vtxq_full,
    input logic vtxq_empty,
    input logic vtx_store,
    input logic [4:0] rec_vtx,
    input logic [4:0] rec_wr,
    input logic [4:0] rec_rd,
    input logic [3:0] vtx_record_tag,
    input logic vtx_record_done,
    input logic frame_end,
    input logic head_dead,
    input logic head_vtx_done,
    input logic track_state,
    input logic o_ready,
    input logic all_sent,
    input logic [4:0] frame_tracks,
    input logic vtx_time
);

  `include "mtf_defs.vh"

  localparam integer DUE_DELAY = D_OUT_F - T_RECORD;
  localparam integer TRAILER_DELAY = D_VTX - L_IN - T_RECORD;  // record to S + D_VTX
  localparam integer VTX_TOP = OTRL_VTX_MASK_LSB + OTRL_VTX_MASK_W - 1;

  wire transfer = m_axis_tvalid && m_axis_tready;
  wire is_header = m_axis_tuser == OBEAT_HEADER;
  wire is_track = m_axis_tuser == OBEAT_TRACK;
  wire is_trailer = m_axis_tuser == OBEAT_TRAILER;
  wire is_abort = is_trailer && m_axis_tdata[OTRL_ABORT_BIT];

  // AXI4-STREAM MASTER
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));
  a_user :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser != 2'd0);
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast == is_trailer);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_in_reset : assert (!m_axis_tvalid);
    end
  end

  // QUEUES
  a_due_queue :
  assert property (@(posedge clk) disable iff (!rst_n) s_rec_valid |-> !dueq_full);
  a_token_queue :
  assert property (@(posedge clk) disable iff (!rst_n) s_sel_valid |-> !tokq_full);
  a_prefetch_over :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_push |-> read_pending && (pf_count != 2'd3 || pf_pop));
  a_prefetch_under :
  assert property (@(posedge clk) disable iff (!rst_n) pf_pop |-> pf_count != 2'd0);

  a_vertex_queue :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> !vtxq_full);
  a_vertex_has_event :
  assert property (@(posedge clk) disable iff (!rst_n) s_vtx_valid |-> !vtxq_empty);

  // VERTEX RECORDS
  // A vertex goes into a waiting record that has none yet, and its tag is
  // that record's. Records take their vertices in pointer order, and a
  // trailer is loaded only from a record that has its vertex, so each kept
  // event gets its vertex exactly once and in release order.
  a_vertex_into_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    vtx_store |-> rec_vtx != rec_wr && (rec_vtx - rec_rd) < (rec_wr - rec_rd) &&
      !vtx_record_done && vtx_record_tag == s_vtx_tag);
  a_trailer_has_vertex :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> head_vtx_done);

  // Vertices arrive in release order, one for every arriving event
  logic [3:0] arrived_tag[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_tag.delete();
    end else begin
      if (s_vtx_valid) begin
        a_vertex_tag_order :
        assert (arrived_tag.size() > 0 && arrived_tag[0] == s_vtx_tag)
        else $error("vertex tag %0d out of release order", s_vtx_tag);
        if (arrived_tag.size() > 0) void'(arrived_tag.pop_front());
      end
      if (arrive) arrived_tag.push_back(s_rec_tag);
    end
  end

  // An abort trailer has zero vertex fields, and the trailer pads with zeros
  a_abort_no_vertex :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && is_abort |-> m_axis_tdata[VTX_TOP:OTRL_VTX_VALID_BIT] == '0);
  a_trailer_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && is_trailer |-> m_axis_tdata[OUT_DATA_W-1:OTRL_VTX_MASK_LSB+N_TRACK] == '0);
  a_stat_vtx :
  assert property (@(posedge clk) disable iff (!rst_n) stat_vtx == $past(
      transfer && is_trailer && m_axis_tdata[OTRL_VTX_VALID_BIT]
  ));

  // A frame whose tracks are all out waits for its vertex time
  c_trailer_waits_vertex :
  cover property (@(posedge clk) disable iff (!rst_n)
    track_state && o_ready && !head_dead && all_sent && frame_tracks != '0 && !vtx_time);
  c_vertex_behind_held_frame :
  cover property (@(posedge clk) disable iff (!rst_n) vtx_store && rec_vtx != rec_rd);

  // The selection of an event is there before its header
  a_header_selected :
  assert property (@(posedge clk) disable iff (!rst_n) load_header |-> head_sel_done);

  // FRAMING
  // Frames never interleave: the receiver's packet state follows the same
  // rule as the chip, kept through a reset of one domain alone.
  logic open;
  logic first_after_reset;

  always @(posedge clk) begin
    if (!frame_rst_n) begin
      open <= 1'b0;
    end else if (transfer) begin
      a_header_outside :
      assert (!is_header || !open)
      else $error("header inside an open frame");
      a_track_inside :
      assert (!is_track || open)
      else $error("track outside a frame");
      a_trailer_inside :
      assert (!is_trailer || open)
      else $error("trailer outside a frame");
      open <= is_header || is_track;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_after_reset <= 1'b1;
    end else if (transfer) begin
      a_abort_first : assert (!is_abort || first_after_reset);
      first_after_reset <= 1'b0;
    end
  end

  // HEADER TIMING AND TAG ORDER
  // A stored event's header is presented DUE_DELAY cycles after its record,
  // and exactly then if the previous trailer was sent before that cycle.
  int unsigned cycle;
  int unsigned due_cycle[$];
  int unsigned trailer_cycle[$];
  int unsigned last_end;
  logic held;
  logic have_tag;
  logic [3:0] last_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      due_cycle.delete();
      trailer_cycle.delete();
      last_end <= 0;
      held <= 1'b0;
      have_tag <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      held  <= m_axis_tvalid && !m_axis_tready;
      if (store) begin
        due_cycle.push_back(cycle + DUE_DELAY);
        trailer_cycle.push_back(cycle + TRAILER_DELAY);
      end
      // A trailer is never presented before S + D_VTX of its event
      if (m_axis_tvalid && is_trailer && !is_abort && !held) begin
        a_trailer_has_frame : assert (trailer_cycle.size() > 0);
        if (trailer_cycle.size() > 0) begin
          a_trailer_not_early :
          assert (cycle >= trailer_cycle[0])
          else $error("trailer %0d cycles before S + D_VTX", trailer_cycle[0] - cycle);
          void'(trailer_cycle.pop_front());
        end
      end
      if (transfer && is_trailer) begin
        last_end <= cycle;
      end
      if (m_axis_tvalid && is_header && !held) begin
        a_header_due : assert (due_cycle.size() > 0);
        if (due_cycle.size() > 0) begin
          a_header_not_early :
          assert (cycle >= due_cycle[0])
          else $error("header %0d cycles early", due_cycle[0] - cycle);
          a_header_on_time :
          assert (cycle == due_cycle[0] || last_end >= due_cycle[0])
          else $error("header %0d cycles late with the port free", cycle - due_cycle[0]);
          void'(due_cycle.pop_front());
        end
        a_tag_order :
        assert (!have_tag ||
                m_axis_tdata[OHDR_DROPPED_LSB+:CNT8_W] == {CNT8_W{1'b1}} ||
                m_axis_tdata[OHDR_TAG_LSB+:TAG_W] ==
                last_tag + 4'd1 + m_axis_tdata[OHDR_DROPPED_LSB+:TAG_W]);
        have_tag <= 1'b1;
        last_tag <= m_axis_tdata[OHDR_TAG_LSB+:TAG_W];
      end
    end
  end

endmodule

bind mtf_out mtf_out_chk u_mtf_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame_rst_n(frame_rst_n),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tuser(m_axis_tuser),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .s_rec_valid(s_rec_valid),
    .s_sel_valid(s_sel_valid),
    .store(store),
    .dueq_full(dueq_full),
    .tokq_full(tokq_full),
    .pf_push(pf_push),
    .pf_pop(pf_pop),
    .pf_count(pf_count_reg),
    .read_pending(read_pending_reg),
    .load_header(load_header),
    .head_sel_done(rec_sel_done_reg[rd]),
    .s_rec_tag(s_rec_tag),
    .s_vtx_valid(s_vtx_valid),
    .s_vtx_tag(s_vtx_tag),
    .stat_vtx(stat_vtx),
    .arrive(arrive),
    .vtxq_full(vtxq_full),
    .vtxq_empty(vtxq_empty),
    .vtx_store(vtx_store),
    .rec_vtx(rec_vtx_reg),
    .rec_wr(rec_wr_reg),
    .rec_rd(rec_rd_reg),
    .vtx_record_tag(rec_tag_reg[vtx]),
    .vtx_record_done(rec_vtx_done_reg[vtx]),
    .frame_end(frame_end),
    .head_dead(head_dead),
    .head_vtx_done(head_vtx),
    .track_state(state_reg == ST_TRACK),
    .o_ready(o_ready),
    .all_sent(sent_reg == frame_tracks_reg),
    .frame_tracks(frame_tracks_reg),
    .vtx_time(vtx_time)
);
