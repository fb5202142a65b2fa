// Bound assertions of mtf_out: AXI4-Stream master rules, framing, queues, header timing and tag order.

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
    // internal
    input logic store,
    input logic dueq_full,
    input logic tokq_full,
    input logic pf_push,
    input logic pf_pop,
    input logic [1:0] pf_count,
    input logic read_pending,
    input logic load_header,
    input logic head_sel_done
);

  `include "mtf_defs.vh"

  localparam integer DUE_DELAY = D_OUT_F - T_RECORD;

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
  int unsigned last_end;
  logic held;
  logic have_tag;
  logic [3:0] last_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      due_cycle.delete();
      last_end <= 0;
      held <= 1'b0;
      have_tag <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      held  <= m_axis_tvalid && !m_axis_tready;
      if (store) begin
        due_cycle.push_back(cycle + DUE_DELAY);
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
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_rst_n  (frame_rst_n),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .s_rec_valid  (s_rec_valid),
    .s_sel_valid  (s_sel_valid),
    .store        (store),
    .dueq_full    (dueq_full),
    .tokq_full    (tokq_full),
    .pf_push      (pf_push),
    .pf_pop       (pf_pop),
    .pf_count     (pf_count_reg),
    .read_pending (read_pending_reg),
    .load_header  (load_header),
    .head_sel_done(rec_sel_done_reg[rd])
);
