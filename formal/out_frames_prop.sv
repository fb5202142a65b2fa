// Formal wrapper for mtf_out on the event chain: one frame per event, in order, on time.

module out_frames_prop #(
    parameter bit READY_HIGH = 1'b0  // tready held high in every cycle
) (
    clk,
    rst_n,
    s_rec_valid,
    s_rec_tag,
    s_rec_event_id,
    s_rec_bunch_id,
    s_rec_status,
    s_rec_n_stubs,
    s_rec_n_drop,
    s_rec_n_ovl,
    sel_n_tracks,
    sel_flags,
    sel_track_ovf,
    sel_sat,
    trk_rd_data,
    vtx_found,
    vtx_z0,
    vtx_sum,
    vtx_mask,
    m_axis_tready,
    pick
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 9;
  localparam integer SEL_DELAY = T_SEL_DONE - T_RECORD;  // record to the selection result
  localparam integer HEADER_DELAY = D_OUT_F - T_RECORD;  // record to the header, S + D_OUT
  localparam integer VTX_DELAY = T_VTX_DONE - T_RECORD;  // record to the vertex
  localparam integer TRAILER_DELAY = HEADER_DELAY + D_VTX - D_OUT;  // record to S + D_VTX
  localparam integer SELQ_W = 3;
  localparam integer SELQ_DEPTH = 1 << SELQ_W;

  input logic clk;
  input logic rst_n;
  input logic s_rec_valid;
  input logic [TAG_W-1:0] s_rec_tag;
  input logic [EVENT_ID_W-1:0] s_rec_event_id;
  input logic [BUNCH_ID_W-1:0] s_rec_bunch_id;
  input logic [N_LANE*LSTAT_W-1:0] s_rec_status;
  input logic [NSTUBS_W-1:0] s_rec_n_stubs;
  input logic [CNT8_W-1:0] s_rec_n_drop;
  input logic [CNT8_W-1:0] s_rec_n_ovl;
  input logic [NCAND_W-1:0] sel_n_tracks;  // free outputs of the cut middle chain
  input logic [EVF_W-1:0] sel_flags;
  input logic sel_track_ovf;
  input logic sel_sat;
  input logic [RES_W-1:0] trk_rd_data;
  input logic vtx_found;  // free vertex fields
  input logic [VTX_Z0_W-1:0] vtx_z0;
  input logic [VTX_SUM_W-1:0] vtx_sum;
  input logic [N_TRACK-1:0] vtx_mask;
  input logic m_axis_tready;
  input logic pick;  // selects the tracked event

  // CHAIN, CUT
  // The release, mtf_stub_fmt and mtf_stub_buf are replaced by the record
  // schedule that stub_buf_banks proves: one record per event at
  // S_F + T_RECORD, at least a slot apart, with tags counted from 0.
  // mtf_ht to mtf_track_sel are replaced by their marker schedule: the
  // selection result of an event arrives at S_F + T_SEL_DONE with its tag,
  // and its track count, flags and track beats are free. mtf_z0_hist is
  // replaced by its vertex record at S_F + T_VTX_DONE, with free fields.
  logic [AGE_W-1:0] now_reg;
  logic [SELQ_W:0] selq_wr_reg;
  logic [SELQ_W:0] selq_rd_reg;
  logic [SELQ_DEPTH-1:0][AGE_W-1:0] selq_due_reg;
  logic [SELQ_DEPTH-1:0][TAG_W-1:0] selq_tag_reg;
  logic sel_valid;
  logic [TAG_W-1:0] sel_tag;
  logic [SELQ_W:0] vtxq_rd_reg;
  logic [SELQ_DEPTH-1:0][AGE_W-1:0] vtxq_due_reg;
  logic vtx_valid;
  logic [TAG_W-1:0] vtx_tag;

  assign vtx_valid = selq_wr_reg != vtxq_rd_reg &&
      vtxq_due_reg[vtxq_rd_reg[SELQ_W-1:0]] == now_reg;
  assign vtx_tag = selq_tag_reg[vtxq_rd_reg[SELQ_W-1:0]];

  assign sel_valid = selq_wr_reg != selq_rd_reg && selq_due_reg[selq_rd_reg[SELQ_W-1:0]] == now_reg;
  assign sel_tag = selq_tag_reg[selq_rd_reg[SELQ_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= '0;
      selq_wr_reg <= '0;
      selq_rd_reg <= '0;
      vtxq_rd_reg <= '0;
    end else begin
      now_reg <= now_reg + 1'b1;
      if (s_rec_valid) begin
        selq_due_reg[selq_wr_reg[SELQ_W-1:0]] <= now_reg + AGE_W'(SEL_DELAY);
        selq_tag_reg[selq_wr_reg[SELQ_W-1:0]] <= s_rec_tag;
        vtxq_due_reg[selq_wr_reg[SELQ_W-1:0]] <= now_reg + AGE_W'(VTX_DELAY);
        selq_wr_reg <= selq_wr_reg + 1'b1;
      end
      if (sel_valid) selq_rd_reg <= selq_rd_reg + 1'b1;
      if (vtx_valid) vtxq_rd_reg <= vtxq_rd_reg + 1'b1;
    end
  end

  // OUTPUT
  logic [NCAND_W-1:0] trk_rd_index;
  logic trk_release;
  logic [OUT_DATA_W-1:0] m_axis_tdata;
  logic [OUT_USER_W-1:0] m_axis_tuser;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic stat_trunc;
  logic stat_evt_drop;
  logic stat_abort;
  logic stat_track_sent;
  logic stat_vtx;

  mtf_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_rst_n    (rst_n),
      .s_rec_valid    (s_rec_valid),
      .s_rec_tag      (s_rec_tag),
      .s_rec_event_id (s_rec_event_id),
      .s_rec_bunch_id (s_rec_bunch_id),
      .s_rec_status   (s_rec_status),
      .s_rec_n_stubs  (s_rec_n_stubs),
      .s_rec_n_drop   (s_rec_n_drop),
      .s_rec_n_ovl    (s_rec_n_ovl),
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

  // RESET
  // One reset at power-up, so no frame is open and no abort trailer is due.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb assume (rst_n == !init_reg);

  // INPUT SCHEDULE
  // Records on one slot grid that starts in the cycle after reset, any slot
  // free to be empty, tags counted from 0, and a track count of at most
  // N_TRACK. A relock, which moves the grid, is left out to keep the run to
  // minutes.
  logic [AGE_W-1:0] slot_reg;  // cycle within the slot

  always_ff @(posedge clk) begin
    if (!rst_n) slot_reg <= '0;
    else slot_reg <= slot_reg == AGE_W'(EVENT_PERIOD - 1) ? '0 : slot_reg + 1'b1;
  end

  logic started_reg;
  logic [AGE_W-1:0] since_start_reg;
  logic [TAG_W-1:0] start_tag_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      since_start_reg <= '0;
    end else if (s_rec_valid) begin
      started_reg <= 1'b1;
      since_start_reg <= AGE_W'(1);
      start_tag_reg <= s_rec_tag;
    end else if (since_start_reg != '1) begin
      since_start_reg <= since_start_reg + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(s_rec_valid && started_reg && since_start_reg < AGE_W'(EVENT_PERIOD)));
      assume (!s_rec_valid || s_rec_tag == (started_reg ? start_tag_reg + 1'b1 : '0));
      assume (sel_n_tracks <= NCAND_W'(N_TRACK));
      assume (!s_rec_valid || slot_reg == '0);
      assume (!READY_HIGH || m_axis_tready);
    end
  end

  // FRAMES
  logic frame_open_reg;
  logic first_header_reg;
  logic [TAG_W-1:0] header_tag_reg;
  logic [NCAND_W-1:0] beats_reg;
  logic header_out;
  logic track_out;
  logic trailer_out;
  logic [TAG_W-1:0] beat_header_tag;
  logic [TAG_W-1:0] beat_trailer_tag;
  logic [CNT8_W-1:0] beat_dropped;

  assign header_out = m_axis_tvalid && m_axis_tuser == OBEAT_HEADER;
  assign track_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRACK;
  assign trailer_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRAILER;
  assign beat_header_tag = m_axis_tdata[OHDR_TAG_LSB+:TAG_W];
  assign beat_trailer_tag = m_axis_tdata[OTRL_TAG_LSB+:TAG_W];
  assign beat_dropped = m_axis_tdata[OHDR_DROPPED_LSB+:CNT8_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open_reg <= 1'b0;
      first_header_reg <= 1'b1;
      beats_reg <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      if (header_out) begin
        frame_open_reg <= 1'b1;
        first_header_reg <= 1'b0;
        header_tag_reg <= beat_header_tag;
        beats_reg <= '0;
      end
      if (track_out) beats_reg <= beats_reg + 1'b1;
      if (trailer_out) frame_open_reg <= 1'b0;
    end
  end

  // Every released event leaves once, in tag order, unless it is counted as
  // dropped. A saturated DROPPED leaves the tag gap open.
  header_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !header_out || beat_dropped == '1 ||
      beat_header_tag == (first_header_reg ? TAG_W'(0) : header_tag_reg + 1'b1) +
      TAG_W'(beat_dropped));
  header_closes_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_out && frame_open_reg));
  track_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !track_out || frame_open_reg);
  trailer_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !trailer_out || frame_open_reg);
  trailer_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !trailer_out || beat_trailer_tag == header_tag_reg);
  trailer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !trailer_out || m_axis_tdata[OTRL_NSENT_LSB+:NCAND_W] == beats_reg);
  trailer_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axis_tvalid || m_axis_tlast == (m_axis_tuser == OBEAT_TRAILER));

  // TRACKED EVENT
  // With tready high since reset, the tracked event's header is on the port
  // in cycle S + D_OUT and not before, its tracks follow on consecutive cycles
  // and its trailer after them, but not before S + D_VTX, with its vertex.
  logic ready_reg;
  logic track_reg;
  logic tracked_reg;
  logic [AGE_W-1:0] age_reg;
  logic [TAG_W-1:0] tag_reg;
  logic [NCAND_W-1:0] tracks_reg;
  logic vtx_found_reg;
  logic [VTX_Z0_W-1:0] vtx_z0_reg;
  logic [VTX_SUM_W-1:0] vtx_sum_reg;
  logic [N_TRACK-1:0] vtx_mask_reg;
  logic [AGE_W-1:0] trailer_age;
  logic own_vertex;
  logic take;
  logic own_header;

  assign take = s_rec_valid && pick && !tracked_reg;
  assign own_header = header_out && beat_header_tag == tag_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b1;
      track_reg <= 1'b0;
      tracked_reg <= 1'b0;
      age_reg <= '0;
    end else begin
      ready_reg <= ready_reg && m_axis_tready;
      if (take) begin
        track_reg <= 1'b1;
        tracked_reg <= 1'b1;
        age_reg <= AGE_W'(1);
        tag_reg <= s_rec_tag;
      end else if (track_reg && age_reg != '1) begin
        age_reg <= age_reg + 1'b1;
      end
      if (track_reg && sel_valid && sel_tag == tag_reg) tracks_reg <= sel_n_tracks;
      if (track_reg && vtx_valid && vtx_tag == tag_reg) begin
        vtx_found_reg <= vtx_found;
        vtx_z0_reg <= vtx_z0;
        vtx_sum_reg <= vtx_sum;
        vtx_mask_reg <= vtx_mask;
      end
    end
  end

  assign trailer_age = AGE_W'(HEADER_DELAY + 1) + AGE_W'(tracks_reg) > AGE_W'(TRAILER_DELAY) ?
      AGE_W'(HEADER_DELAY + 1) + AGE_W'(tracks_reg) : AGE_W'(TRAILER_DELAY);
  assign own_vertex = m_axis_tdata[OTRL_VTX_VALID_BIT] == vtx_found_reg &&
      m_axis_tdata[OTRL_VTX_Z0_LSB+:VTX_Z0_W] == vtx_z0_reg &&
      m_axis_tdata[OTRL_VTX_SUM_LSB+:VTX_SUM_W] == vtx_sum_reg &&
      m_axis_tdata[OTRL_VTX_MASK_LSB+:N_TRACK] == vtx_mask_reg;

  header_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && own_header) || age_reg >= AGE_W'(HEADER_DELAY));
  header_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && ready_reg && age_reg == AGE_W'(HEADER_DELAY)) || own_header);
  tracks_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && ready_reg && age_reg > AGE_W'(HEADER_DELAY) &&
        age_reg <= AGE_W'(HEADER_DELAY) + AGE_W'(tracks_reg)) || track_out);
  trailer_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && ready_reg && age_reg > AGE_W'(HEADER_DELAY) + AGE_W'(tracks_reg) &&
        age_reg < trailer_age) || !m_axis_tvalid);
  trailer_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && ready_reg && age_reg == trailer_age) ||
      (trailer_out && beat_trailer_tag == tag_reg && own_vertex));

endmodule
