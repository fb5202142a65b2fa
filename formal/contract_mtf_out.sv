// Event-marker contract of mtf_out: one frame per record, in order, with the header at its fixed time.

module mtf_out_contract #(
    parameter bit UNIT_PROOF = 1'b1  // 1: assume the inputs, assert the outputs
) (
    clk,
    rst_n,
    frame_rst_n,
    s_rec_valid,
    s_rec_tag,
    s_rec_event_id,
    s_rec_bunch_id,
    s_sel_valid,
    s_sel_tag,
    s_sel_n_tracks,
    s_vtx_valid,
    s_vtx_tag,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 9;
  localparam integer SEL_DELAY = T_SEL_DONE - T_RECORD;  // record to its selection result
  localparam integer HEADER_DELAY = D_OUT_F - T_RECORD;  // record to its header, S + D_OUT
  localparam integer VTX_DELAY = T_VTX_DONE - T_RECORD;  // record to its vertex
  localparam integer VTX_AFTER = D_VTX - D_OUT;  // header cycle to the earliest trailer
  localparam integer TRAILER_DELAY = HEADER_DELAY + VTX_AFTER;  // record to S + D_VTX
  // records that can arrive within TRAILER_DELAY cycles, the oldest in the last entry
  localparam integer DEPTH = (TRAILER_DELAY + EVENT_PERIOD - 1) / EVENT_PERIOD;

  input logic clk;
  input logic rst_n;
  input logic frame_rst_n;
  input logic s_rec_valid;
  input logic [TAG_W-1:0] s_rec_tag;
  input logic [EVENT_ID_W-1:0] s_rec_event_id;
  input logic [BUNCH_ID_W-1:0] s_rec_bunch_id;
  input logic s_sel_valid;
  input logic [TAG_W-1:0] s_sel_tag;
  input logic [NCAND_W-1:0] s_sel_n_tracks;
  input logic s_vtx_valid;
  input logic [TAG_W-1:0] s_vtx_tag;
  input logic [OUT_DATA_W-1:0] m_axis_tdata;
  input logic [OUT_USER_W-1:0] m_axis_tuser;
  input logic m_axis_tlast;
  input logic m_axis_tvalid;
  input logic m_axis_tready;

  // LAST RECORDS IN
  logic [DEPTH-1:0] seen_reg;
  logic [AGE_W-1:0] age_reg[DEPTH];
  logic [TAG_W-1:0] tag_reg[DEPTH];
  logic [EVENT_ID_W-1:0] event_id_reg[DEPTH];
  logic [BUNCH_ID_W-1:0] bunch_id_reg[DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= '0;
      for (int entry = 0; entry < DEPTH; entry++) age_reg[entry] <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (s_rec_valid) begin
          if (entry == 0) begin
            seen_reg[entry] <= 1'b1;
            age_reg[entry] <= AGE_W'(1);
          end else begin
            seen_reg[entry] <= seen_reg[entry-1];
            age_reg[entry] <= age_reg[entry-1] == '1 ? age_reg[entry-1] : age_reg[entry-1] + 1'b1;
          end
        end else if (age_reg[entry] != '1) begin
          age_reg[entry] <= age_reg[entry] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_rec_valid) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        tag_reg[entry] <= entry == 0 ? s_rec_tag : tag_reg[entry-1];
        event_id_reg[entry] <= entry == 0 ? s_rec_event_id : event_id_reg[entry-1];
        bunch_id_reg[entry] <= entry == 0 ? s_rec_bunch_id : bunch_id_reg[entry-1];
      end
    end
  end

  // OUTPUT BEATS
  logic header_out;
  logic track_out;
  logic trailer_out;
  logic abort_out;
  logic transfer;
  logic [TAG_W-1:0] header_tag;
  logic [TAG_W-1:0] trailer_tag;
  logic [NCAND_W-1:0] header_tracks;
  logic [NCAND_W-1:0] trailer_sent;
  logic [CNT8_W-1:0] header_dropped;

  assign header_out = m_axis_tvalid && m_axis_tuser == OBEAT_HEADER;
  assign track_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRACK;
  assign trailer_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRAILER;
  assign abort_out = trailer_out && m_axis_tdata[OTRL_ABORT_BIT];
  assign transfer = m_axis_tvalid && m_axis_tready;
  assign header_tag = m_axis_tdata[OHDR_TAG_LSB+:TAG_W];
  assign trailer_tag = m_axis_tdata[OTRL_TAG_LSB+:TAG_W];
  assign header_tracks = m_axis_tdata[OHDR_NTRACKS_LSB+:NCAND_W];
  assign trailer_sent = m_axis_tdata[OTRL_NSENT_LSB+:NCAND_W];
  assign header_dropped = m_axis_tdata[OHDR_DROPPED_LSB+:CNT8_W];

  // counts, event ID and tag of an abort trailer
  logic abort_clear;

  assign abort_clear = trailer_sent == '0 && m_axis_tdata[OTRL_NCUT_LSB+:NCAND_W] == '0 &&
      m_axis_tdata[OTRL_EVENT_LSB+:EVENT_ID_W] == '0 && trailer_tag == '0 &&
      m_axis_tdata[OTRL_VTX_MASK_LSB+OTRL_VTX_MASK_W-1:OTRL_VTX_VALID_BIT] == '0;

  // FRAME AT THE RECEIVER
  // The receiver keeps its open frame through a reset of one domain alone,
  // so the frame flag follows frame_rst_n and the rest follows rst_n.
  logic frame_open_reg;
  logic [TAG_W-1:0] frame_tag_reg;
  logic [NCAND_W-1:0] frame_tracks_reg;
  logic [NCAND_W-1:0] beats_reg;
  logic first_header_reg;
  logic after_reset_reg;  // no beat accepted since reset
  logic resumed_reg;  // past the first cycle after reset
  logic ready_reg;  // tready high since reset

  always_ff @(posedge clk) begin
    if (!frame_rst_n) frame_open_reg <= 1'b0;
    else if (transfer && header_out) frame_open_reg <= 1'b1;
    else if (transfer && trailer_out) frame_open_reg <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_header_reg <= 1'b1;
      after_reset_reg <= 1'b1;
      resumed_reg <= 1'b0;
      ready_reg <= 1'b1;
    end else begin
      resumed_reg <= 1'b1;
      if (transfer) after_reset_reg <= 1'b0;
      if (transfer && header_out) first_header_reg <= 1'b0;
      ready_reg <= ready_reg && m_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    if (transfer && header_out) begin
      frame_tag_reg <= header_tag;
      frame_tracks_reg <= header_tracks;
      beats_reg <= '0;
    end else if (transfer && track_out) begin
      beats_reg <= beats_reg + 1'b1;
    end
  end

  // INPUT PROPERTIES
  logic record_spacing_ok;
  logic record_order_ok;
  logic select_on_time_ok;
  logic select_fields_ok;
  logic vertex_on_time_ok;
  logic vertex_tag_ok;

  assign record_spacing_ok = !(s_rec_valid && seen_reg[0] && age_reg[0] < AGE_W'(EVENT_PERIOD));
  assign record_order_ok = !s_rec_valid ||
      s_rec_tag == (seen_reg[0] ? tag_reg[0] + 1'b1 : TAG_W'(0));

  always_comb begin
    select_on_time_ok = !s_sel_valid;
    select_fields_ok = 1'b1;
    vertex_on_time_ok = !s_vtx_valid;
    vertex_tag_ok = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (seen_reg[entry] && age_reg[entry] == AGE_W'(SEL_DELAY)) begin
        select_on_time_ok = s_sel_valid;
        select_fields_ok = s_sel_tag == tag_reg[entry] && s_sel_n_tracks <= NCAND_W'(N_TRACK);
      end
      if (seen_reg[entry] && age_reg[entry] == AGE_W'(VTX_DELAY)) begin
        vertex_on_time_ok = s_vtx_valid;
        vertex_tag_ok = s_vtx_tag == tag_reg[entry];
      end
    end
  end

  // OUTPUT PROPERTIES
  logic header_order;
  logic header_not_early;
  logic header_due;
  logic due_header_ok;

  // DROPPED saturates at 255, and a longer run of drops leaves the tag gap open
  assign header_order = !header_out || header_dropped == '1 || header_tag ==
      (first_header_reg ? TAG_W'(0) : frame_tag_reg + 1'b1) + TAG_W'(header_dropped);

  always_comb begin
    header_due = 1'b0;
    due_header_ok = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (seen_reg[entry] && age_reg[entry] == AGE_W'(HEADER_DELAY)) begin
        header_due = 1'b1;
        due_header_ok = header_out && header_tag == tag_reg[entry] &&
            m_axis_tdata[OHDR_EVENT_LSB+:EVENT_ID_W] == event_id_reg[entry] &&
            m_axis_tdata[OHDR_BUNCH_LSB+:BUNCH_ID_W] == bunch_id_reg[entry];
      end
    end
  end

  // RECORDS DUE AND NOT YET SENT
  // Records that reached their header cycle, less the headers sent and the
  // events they count as dropped. A header and its dropped events must all be
  // due. The count saturates, and a saturated DROPPED field leaves it open.
  // It is sized for a full record FIFO whose every header counts 255 dropped
  // events, because a narrower count saturates under a long stall and then
  // falls below the events that are really due.
  localparam integer OWED_W = $clog2(RECORD_DEPTH) + CNT8_W + 1;

  logic [OWED_W-1:0] owed_reg;
  logic [OWED_W-1:0] owed_now;
  logic [OWED_W-1:0] owed_sent;

  assign owed_now = owed_reg + OWED_W'(header_due && owed_reg != '1);
  assign owed_sent = OWED_W'(header_dropped) + 1'b1;
  assign header_not_early = header_dropped == '1 || owed_now >= owed_sent;

  // VERTEX TIME
  // Cycles since the newest event reached its header cycle, held at
  // VTX_AFTER. With tready high the open frame is that event's, and its
  // trailer waits for S + D_VTX.
  localparam integer SINCE_W = $clog2(VTX_AFTER + 1);

  logic [SINCE_W-1:0] since_due_reg;
  logic [SINCE_W-1:0] since_due;
  logic vertex_time;

  assign since_due = header_due ? '0 : since_due_reg;
  assign vertex_time = since_due == SINCE_W'(VTX_AFTER);

  always_ff @(posedge clk) begin
    if (!rst_n) since_due_reg <= SINCE_W'(VTX_AFTER);
    else if (since_due != SINCE_W'(VTX_AFTER)) since_due_reg <= since_due + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= '0;
    end else if (transfer && header_out) begin
      owed_reg <= header_dropped == '1 ? '1 : owed_now >= owed_sent ? owed_now - owed_sent : '0;
    end else begin
      owed_reg <= owed_now;
    end
  end

  if (UNIT_PROOF) begin : g_unit
    rec_spacing : assume property (@(posedge clk) disable iff (!rst_n) record_spacing_ok);
    rec_order : assume property (@(posedge clk) disable iff (!rst_n) record_order_ok);
    sel_on_time : assume property (@(posedge clk) disable iff (!rst_n) select_on_time_ok);
    sel_fields : assume property (@(posedge clk) disable iff (!rst_n) select_fields_ok);
    vtx_on_time : assume property (@(posedge clk) disable iff (!rst_n) vertex_on_time_ok);
    vtx_tag : assume property (@(posedge clk) disable iff (!rst_n) vertex_tag_ok);
  end else begin : g_top
    rec_spacing : assert property (@(posedge clk) disable iff (!rst_n) record_spacing_ok);
    rec_order : assert property (@(posedge clk) disable iff (!rst_n) record_order_ok);
    sel_on_time : assert property (@(posedge clk) disable iff (!rst_n) select_on_time_ok);
    sel_fields : assert property (@(posedge clk) disable iff (!rst_n) select_fields_ok);
    vtx_on_time : assert property (@(posedge clk) disable iff (!rst_n) vertex_on_time_ok);
    vtx_tag : assert property (@(posedge clk) disable iff (!rst_n) vertex_tag_ok);
  end

  // The output properties are listed once and turned into assertions or
  // assumptions by the macro, so both proofs read the same text.
`define MTF_OUT_GUARANTEE(name, expr) \
  if (UNIT_PROOF) begin : g_unit_``name \
    name : assert property (@(posedge clk) disable iff (!rst_n) expr); \
  end else begin : g_top_``name \
    name : assume property (@(posedge clk) disable iff (!rst_n) expr); \
  end

  `MTF_OUT_GUARANTEE(header_in_order, header_order)
  `MTF_OUT_GUARANTEE(header_closes_frame, !(header_out && frame_open_reg))
  `MTF_OUT_GUARANTEE(header_track_cap, !header_out || header_tracks <= NCAND_W'(N_TRACK))
  `MTF_OUT_GUARANTEE(header_after_due, !header_out || header_not_early)
  `MTF_OUT_GUARANTEE(track_in_frame, !track_out || frame_open_reg)
  `MTF_OUT_GUARANTEE(trailer_in_frame, !trailer_out || frame_open_reg)
  `MTF_OUT_GUARANTEE(trailer_tag_matches, !trailer_out || abort_out || trailer_tag == frame_tag_reg)
  `MTF_OUT_GUARANTEE(trailer_count, !trailer_out || abort_out || trailer_sent == beats_reg)
  `MTF_OUT_GUARANTEE(abort_after_reset, !abort_out || after_reset_reg)
  `MTF_OUT_GUARANTEE(abort_first, !(m_axis_tvalid && after_reset_reg && frame_open_reg) || abort_out)
  `MTF_OUT_GUARANTEE(abort_fields, !abort_out || abort_clear)
  `MTF_OUT_GUARANTEE(trailer_last, !m_axis_tvalid || m_axis_tlast == trailer_out)
  `MTF_OUT_GUARANTEE(header_on_grid, !(ready_reg && header_out) || header_due)
  `MTF_OUT_GUARANTEE(header_on_time, !(ready_reg && header_due) || due_header_ok)
  // A frame left open by a reset gets its abort trailer in the second cycle
  // after reset, one cycle late for the frame
  `MTF_OUT_GUARANTEE(abort_on_time,
                     !(ready_reg && frame_open_reg && after_reset_reg && resumed_reg) || abort_out)
  // A frame pauses only after its last track, until S + D_VTX
  `MTF_OUT_GUARANTEE(frame_no_gap,
                     !(ready_reg && frame_open_reg && !after_reset_reg) || track_out || trailer_out ||
                     (beats_reg == frame_tracks_reg && !vertex_time))
  `MTF_OUT_GUARANTEE(trailer_on_time,
                     !(ready_reg && frame_open_reg && !after_reset_reg &&
                       beats_reg == frame_tracks_reg && vertex_time) || trailer_out)
  `MTF_OUT_GUARANTEE(trailer_not_early, !(ready_reg && trailer_out && !abort_out) || vertex_time)
  `MTF_OUT_GUARANTEE(track_within_count,
                     !(ready_reg && track_out) || beats_reg < frame_tracks_reg)
  `MTF_OUT_GUARANTEE(trailer_complete,
                     !(ready_reg && trailer_out && !abort_out) || trailer_sent == frame_tracks_reg)

`undef MTF_OUT_GUARANTEE

  // The only guarantee that holds in reset as well
  if (UNIT_PROOF) begin : g_unit_idle_in_reset
    idle_in_reset : assert property (@(posedge clk) rst_n || !m_axis_tvalid);
  end else begin : g_top_idle_in_reset
    idle_in_reset : assume property (@(posedge clk) rst_n || !m_axis_tvalid);
  end

endmodule
