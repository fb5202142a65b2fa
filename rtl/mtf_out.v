// Output framing: one header, the selected tracks and a trailer per event on a 128-bit stream.

module mtf_out (
    clk,
    rst_n,
    frame_rst_n,
    s_rec_valid,
    s_rec_tag,
    s_rec_event_id,
    s_rec_bunch_id,
    s_rec_status,
    s_rec_n_stubs,
    s_rec_n_drop,
    s_rec_n_ovl,
    s_sel_valid,
    s_sel_tag,
    s_sel_n_tracks,
    s_sel_flags,
    s_sel_track_ovf,
    s_sel_sat,
    s_vtx_valid,
    s_vtx_tag,
    s_vtx_found,
    s_vtx_z0,
    s_vtx_sum,
    s_vtx_mask,
    trk_rd_index,
    trk_rd_data,
    trk_release,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    stat_trunc,
    stat_evt_drop,
    stat_abort,
    stat_track_sent,
    stat_vtx
);

  `include "mtf_defs.vh"

  localparam integer REC_W = $clog2(RECORD_DEPTH);
  localparam integer STATUS_W = N_LANE * LSTAT_W;
  // Events between their record and their due cycle, rounded up to a power of two
  localparam integer DUEQ_W = $clog2((D_OUT_F - T_RECORD + EVENT_PERIOD - 1) / EVENT_PERIOD + 1);
  localparam integer DUEQ_DEPTH = 1 << DUEQ_W;
  localparam integer TOKQ_W = 2;
  localparam integer TOKQ_DEPTH = 1 << TOKQ_W;
  localparam integer PF_DEPTH = 3;  // prefetched tracks and the read in flight
  localparam integer TIME_W = 9;
  // The due pop is registered, and the header is loaded into the output
  // register one cycle later, so the pop comes two cycles before S + D_OUT.
  localparam integer DUE_DELAY = D_OUT_F - T_RECORD - 2;
  localparam [TIME_W-1:0] DUE_OFFSET = DUE_DELAY[TIME_W-1:0];
  localparam [REC_W:0] REC_FULL = RECORD_DEPTH[REC_W:0];
  // Events between their record and their vertex, rounded up to a power of two
  localparam integer VTXQ_W = $clog2((T_VTX_DONE - T_RECORD + EVENT_PERIOD - 1) / EVENT_PERIOD + 1);
  localparam integer VTXQ_DEPTH = 1 << VTXQ_W;
  // The wait starts at the due pop, two cycles before S + D_OUT, and the
  // trailer is loaded one cycle before it is presented, so S + D_VTX is
  // reached when it has counted D_VTX - D_OUT cycles.
  localparam integer VTX_WAIT = D_VTX - D_OUT;
  localparam integer WAIT_W = $clog2(VTX_WAIT + 1);
  localparam [WAIT_W-1:0] WAIT_LOAD = VTX_WAIT[WAIT_W-1:0];

  // Frame states
  localparam [2:0] ST_RESUME = 3'd0;  // first cycle after reset
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_TRACK = 3'd2;
  localparam [2:0] ST_ABORT = 3'd3;  // abort trailer in the output register

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire frame_rst_n;
  // event records
  input wire s_rec_valid;
  input wire [TAG_W-1:0] s_rec_tag;
  input wire [EVENT_ID_W-1:0] s_rec_event_id;
  input wire [BUNCH_ID_W-1:0] s_rec_bunch_id;
  input wire [STATUS_W-1:0] s_rec_status;
  input wire [NSTUBS_W-1:0] s_rec_n_stubs;
  input wire [CNT8_W-1:0] s_rec_n_drop;
  input wire [CNT8_W-1:0] s_rec_n_ovl;
  // selection results
  input wire s_sel_valid;
  input wire [TAG_W-1:0] s_sel_tag;
  input wire [NCAND_W-1:0] s_sel_n_tracks;
  input wire [EVF_W-1:0] s_sel_flags;
  input wire s_sel_track_ovf;
  input wire s_sel_sat;
  // vertex records, one per released event at S_F + T_VTX_DONE
  input wire s_vtx_valid;
  input wire [TAG_W-1:0] s_vtx_tag;  // for assertions only
  input wire s_vtx_found;
  input wire [VTX_Z0_W-1:0] s_vtx_z0;
  input wire [VTX_SUM_W-1:0] s_vtx_sum;
  input wire [N_TRACK-1:0] s_vtx_mask;
  // track set of the oldest unreleased selection
  output wire [NCAND_W-1:0] trk_rd_index;
  input wire [RES_W-1:0] trk_rd_data;
  output wire trk_release;
  // output stream
  output wire [OUT_DATA_W-1:0] m_axis_tdata;
  output wire [OUT_USER_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  // statistics
  output reg stat_trunc;
  output reg stat_evt_drop;
  output reg stat_abort;
  output reg stat_track_sent;
  output reg stat_vtx;

  // OUTPUT REGISTER
  reg o_valid_reg;
  reg [OUT_DATA_W-1:0] o_data_reg;
  reg [OUT_USER_W-1:0] o_user_reg;

  // The synchronized reset asserts without a clock, so the valid is gated
  // with it to keep tvalid low in every reset cycle.
  assign m_axis_tvalid = o_valid_reg && rst_n;
  assign m_axis_tdata  = o_data_reg;
  assign m_axis_tuser  = o_user_reg;
  assign m_axis_tlast  = o_user_reg == OBEAT_TRAILER;

  wire o_ready = !o_valid_reg || m_axis_tready;
  wire transfer = m_axis_tvalid && m_axis_tready;

  // TIME BASE
  reg [TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {TIME_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // RECORD FIFO
  // Records stay from arrival until their trailer enters the output register.
  // Pointers carry a wrap bit: rd is the frame being sent, due the next record
  // to become due, sel the next record waiting for its selection result.
  reg [REC_W:0] rec_wr_reg;
  reg [REC_W:0] rec_rd_reg;
  reg [REC_W:0] rec_due_reg;
  reg [REC_W:0] rec_sel_reg;
  reg [TAG_W-1:0] rec_tag_reg[0:RECORD_DEPTH-1];
  reg [EVENT_ID_W-1:0] rec_event_id_reg[0:RECORD_DEPTH-1];
  reg [BUNCH_ID_W-1:0] rec_bunch_id_reg[0:RECORD_DEPTH-1];
  reg [STATUS_W-1:0] rec_status_reg[0:RECORD_DEPTH-1];
  reg [NSTUBS_W-1:0] rec_n_stubs_reg[0:RECORD_DEPTH-1];
  reg [CNT8_W-1:0] rec_n_drop_reg[0:RECORD_DEPTH-1];
  reg [CNT8_W-1:0] rec_n_ovl_reg[0:RECORD_DEPTH-1];
  reg [CNT8_W-1:0] rec_dropped_reg[0:RECORD_DEPTH-1];
  reg [RECORD_DEPTH-1:0] rec_sel_done_reg;
  reg [NCAND_W-1:0] rec_n_tracks_reg[0:RECORD_DEPTH-1];
  reg [EVF_W-1:0] rec_flags_reg[0:RECORD_DEPTH-1];
  reg [RECORD_DEPTH-1:0] rec_track_ovf_reg;
  reg [RECORD_DEPTH-1:0] rec_sat_reg;
  reg [RECORD_DEPTH-1:0] rec_dead_reg;  // a later event became due
  reg [REC_W:0] rec_vtx_reg;  // next record to take a vertex
  reg [RECORD_DEPTH-1:0] rec_vtx_done_reg;
  reg [RECORD_DEPTH-1:0] rec_vtx_found_reg;
  reg [VTX_Z0_W-1:0] rec_vtx_z0_reg[0:RECORD_DEPTH-1];
  reg [VTX_SUM_W-1:0] rec_vtx_sum_reg[0:RECORD_DEPTH-1];
  reg [N_TRACK-1:0] rec_vtx_mask_reg[0:RECORD_DEPTH-1];

  wire [REC_W-1:0] rd = rec_rd_reg[REC_W-1:0];
  wire [REC_W-1:0] wr = rec_wr_reg[REC_W-1:0];
  wire [REC_W-1:0] due = rec_due_reg[REC_W-1:0];
  wire [REC_W-1:0] sel = rec_sel_reg[REC_W-1:0];
  wire [REC_W-1:0] vtx = rec_vtx_reg[REC_W-1:0];
  wire [REC_W:0] rec_count = rec_wr_reg - rec_rd_reg;
  wire [REC_W:0] due_count = rec_due_reg - rec_rd_reg;
  wire rec_full = rec_count == REC_FULL;
  wire head_due = due_count != {(REC_W + 1) {1'b0}};
  wire head_dead = head_due && rec_dead_reg[rd];

  // DUE QUEUE
  // Every arriving event, stored or not, becomes due in order.
  reg [DUEQ_W:0] dueq_wr_reg;
  reg [DUEQ_W:0] dueq_rd_reg;
  reg [TIME_W-1:0] dueq_stamp_reg[0:DUEQ_DEPTH-1];
  reg [DUEQ_DEPTH-1:0] dueq_stored_reg;
  reg [TAG_W-1:0] dueq_tag_reg[0:DUEQ_DEPTH-1];

  wire [DUEQ_W-1:0] dueq_head = dueq_rd_reg[DUEQ_W-1:0];
  wire dueq_empty = dueq_wr_reg == dueq_rd_reg;
  wire dueq_full = (dueq_wr_reg ^ dueq_rd_reg) == {1'b1, {DUEQ_W{1'b0}}};
  wire due_now = !dueq_empty && dueq_stamp_reg[dueq_head] == now_reg;
  wire due_stored = due_now && dueq_stored_reg[dueq_head];
  wire due_drop = due_now && !dueq_stored_reg[dueq_head];
  wire [TAG_W-1:0] due_tag = dueq_tag_reg[dueq_head];

  wire arrive = s_rec_valid && !dueq_full;
  wire store = arrive && !rec_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      dueq_wr_reg <= {(DUEQ_W + 1) {1'b0}};
      dueq_rd_reg <= {(DUEQ_W + 1) {1'b0}};
    end else begin
      if (arrive) begin
        dueq_wr_reg <= dueq_wr_reg + 1'b1;
      end
      if (due_now) begin
        dueq_rd_reg <= dueq_rd_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (arrive) begin
      dueq_stamp_reg[dueq_wr_reg[DUEQ_W-1:0]]  <= now_reg + DUE_OFFSET;
      dueq_stored_reg[dueq_wr_reg[DUEQ_W-1:0]] <= !rec_full;
      dueq_tag_reg[dueq_wr_reg[DUEQ_W-1:0]]    <= s_rec_tag;
    end
  end

  // Drops are counted in the DROPPED field of the next stored event
  reg [CNT8_W-1:0] pending_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_drop_reg <= {CNT8_W{1'b0}};
    end else if (due_stored) begin
      pending_drop_reg <= {CNT8_W{1'b0}};
    end else if (due_drop && pending_drop_reg != {CNT8_W{1'b1}}) begin
      pending_drop_reg <= pending_drop_reg + 1'b1;
    end
  end

  // VERTEX QUEUE
  // Every arriving event, stored or not, gets its vertex in order. The stored
  // flag steers the vertex into the next record or discards it, because tags
  // repeat among the held records once an event has been dropped.
  reg [VTXQ_W:0] vtxq_wr_reg;
  reg [VTXQ_W:0] vtxq_rd_reg;
  reg [VTXQ_DEPTH-1:0] vtxq_stored_reg;

  wire [VTXQ_W-1:0] vtxq_head = vtxq_rd_reg[VTXQ_W-1:0];
  wire vtxq_empty = vtxq_wr_reg == vtxq_rd_reg;
  wire vtxq_full = (vtxq_wr_reg ^ vtxq_rd_reg) == {1'b1, {VTXQ_W{1'b0}}};
  wire vtx_push = arrive && !vtxq_full;
  wire vtx_take = s_vtx_valid && !vtxq_empty;
  wire vtx_store = vtx_take && vtxq_stored_reg[vtxq_head];

  always @(posedge clk) begin
    if (!rst_n) begin
      vtxq_wr_reg <= {(VTXQ_W + 1) {1'b0}};
      vtxq_rd_reg <= {(VTXQ_W + 1) {1'b0}};
    end else begin
      if (vtx_push) begin
        vtxq_wr_reg <= vtxq_wr_reg + 1'b1;
      end
      if (vtx_take) begin
        vtxq_rd_reg <= vtxq_rd_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (vtx_push) begin
      vtxq_stored_reg[vtxq_wr_reg[VTXQ_W-1:0]] <= !rec_full;
    end
  end

  // The vertex tag is compared with the record's by the bound checker only
  wire unused_vtx_tag = ^s_vtx_tag;

  // Wait of the newest due event for its vertex time
  reg [WAIT_W-1:0] vtx_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vtx_wait_reg <= {WAIT_W{1'b0}};
    end else if (due_now) begin
      vtx_wait_reg <= WAIT_LOAD;
    end else if (vtx_wait_reg != {WAIT_W{1'b0}}) begin
      vtx_wait_reg <= vtx_wait_reg - 1'b1;
    end
  end

  // SELECTION RESULTS
  wire sel_match = s_sel_valid && rec_sel_reg != rec_wr_reg && rec_tag_reg[sel] == s_sel_tag;

  // FRAME STATE
  reg [2:0] state_reg;
  reg [NCAND_W-1:0] sent_reg;
  reg [NCAND_W-1:0] frame_tracks_reg;
  reg frame_open_reg;

  // The abort trailer leaves the port free in the cycle it is accepted
  wire port_free = state_reg == ST_IDLE || state_reg == ST_ABORT && transfer;
  wire load_header = port_free && head_due && o_ready;
  // A frame that is not cut waits for S + D_VTX. A dead head is past it,
  // because a later event became due at least a slot after it.
  wire vtx_time = vtx_wait_reg == {WAIT_W{1'b0}};
  wire frame_end = state_reg == ST_TRACK && o_ready &&
      (head_dead || sent_reg == frame_tracks_reg && vtx_time);
  wire pop = frame_end;
  wire skip_sel = load_header && rec_sel_reg == rec_rd_reg;

  // Record pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_wr_reg  <= {(REC_W + 1) {1'b0}};
      rec_rd_reg  <= {(REC_W + 1) {1'b0}};
      rec_due_reg <= {(REC_W + 1) {1'b0}};
      rec_sel_reg <= {(REC_W + 1) {1'b0}};
      rec_vtx_reg <= {(REC_W + 1) {1'b0}};
    end else begin
      if (store) begin
        rec_wr_reg <= rec_wr_reg + 1'b1;
      end
      if (pop) begin
        rec_rd_reg <= rec_rd_reg + 1'b1;
      end
      if (due_stored) begin
        rec_due_reg <= rec_due_reg + 1'b1;
      end
      if (sel_match || skip_sel) begin
        rec_sel_reg <= rec_sel_reg + 1'b1;
      end
      if (vtx_store) begin
        rec_vtx_reg <= rec_vtx_reg + 1'b1;
      end
    end
  end

  // Record fields
  // On a due, every record that is already due is dead: it sends no more tracks.
  wire [RECORD_DEPTH-1:0] already_due;

  genvar gk;
  generate
    for (gk = 0; gk < RECORD_DEPTH; gk = gk + 1) begin : g_due_range
      wire [REC_W-1:0] offset = gk[REC_W-1:0] - rd;
      assign already_due[gk] = {1'b0, offset} < due_count;
    end
  endgenerate

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < RECORD_DEPTH; k = k + 1) begin
      if (store && wr == k[REC_W-1:0]) begin
        rec_tag_reg[k] <= s_rec_tag;
        rec_event_id_reg[k] <= s_rec_event_id;
        rec_bunch_id_reg[k] <= s_rec_bunch_id;
        rec_status_reg[k] <= s_rec_status;
        rec_n_stubs_reg[k] <= s_rec_n_stubs;
        rec_n_drop_reg[k] <= s_rec_n_drop;
        rec_n_ovl_reg[k] <= s_rec_n_ovl;
        rec_sel_done_reg[k] <= 1'b0;
        rec_dead_reg[k] <= 1'b0;
        rec_vtx_done_reg[k] <= 1'b0;
      end else begin
        if (vtx_store && vtx == k[REC_W-1:0]) begin
          rec_vtx_done_reg[k] <= 1'b1;
          rec_vtx_found_reg[k] <= s_vtx_found;
          rec_vtx_z0_reg[k] <= s_vtx_z0;
          rec_vtx_sum_reg[k] <= s_vtx_sum;
          rec_vtx_mask_reg[k] <= s_vtx_mask;
        end
        if (sel_match && sel == k[REC_W-1:0]) begin
          rec_sel_done_reg[k] <= 1'b1;
          rec_n_tracks_reg[k] <= s_sel_n_tracks;
          rec_flags_reg[k] <= s_sel_flags;
          rec_track_ovf_reg[k] <= s_sel_track_ovf;
          rec_sat_reg[k] <= s_sel_sat;
        end
        if (due_stored && due == k[REC_W-1:0]) begin
          rec_dropped_reg[k] <= pending_drop_reg;
        end
        if (due_now && already_due[k]) begin
          rec_dead_reg[k] <= 1'b1;
        end
      end
    end
  end

  // TRACK SET TOKENS
  // One token per selection result, in order, each standing for a track set
  // in mtf_track_sel. A token dies when its frame can read no more tracks or
  // a later event becomes due, and the oldest dead token is released.
  reg [TOKQ_W:0] tokq_wr_reg;
  reg [TOKQ_W:0] tokq_rd_reg;
  reg [TAG_W-1:0] tokq_tag_reg[0:TOKQ_DEPTH-1];
  reg [TOKQ_DEPTH-1:0] tokq_dead_reg;

  wire [TOKQ_W-1:0] tokq_head = tokq_rd_reg[TOKQ_W-1:0];
  wire tokq_empty = tokq_wr_reg == tokq_rd_reg;
  wire tokq_full = (tokq_wr_reg ^ tokq_rd_reg) == {1'b1, {TOKQ_W{1'b0}}};
  wire tokq_push = s_sel_valid && !tokq_full;

  assign trk_release = !tokq_empty && tokq_dead_reg[tokq_head];

  always @(posedge clk) begin
    if (!rst_n) begin
      tokq_wr_reg <= {(TOKQ_W + 1) {1'b0}};
      tokq_rd_reg <= {(TOKQ_W + 1) {1'b0}};
    end else begin
      if (tokq_push) begin
        tokq_wr_reg <= tokq_wr_reg + 1'b1;
      end
      if (trk_release) begin
        tokq_rd_reg <= tokq_rd_reg + 1'b1;
      end
    end
  end

  integer t;
  always @(posedge clk) begin
    for (t = 0; t < TOKQ_DEPTH; t = t + 1) begin
      if (tokq_push && tokq_wr_reg[TOKQ_W-1:0] == t[TOKQ_W-1:0]) begin
        tokq_tag_reg[t]  <= s_sel_tag;
        tokq_dead_reg[t] <= !sel_match;
      end else if ((due_now && (due_drop || tokq_tag_reg[t] != due_tag)) ||
                   (pop && tokq_tag_reg[t] == rec_tag_reg[rd])) begin
        tokq_dead_reg[t] <= 1'b1;
      end
    end
  end

  // TRACK PREFETCH
  // Reads run ahead of the output register so that tracks leave on
  // consecutive cycles after the header.
  reg [NCAND_W-1:0] fetch_reg;
  reg read_pending_reg;
  reg [RES_W-1:0] pf_data_reg[0:PF_DEPTH-1];
  reg [1:0] pf_wr_reg;
  reg [1:0] pf_rd_reg;
  reg [1:0] pf_count_reg;

  wire token_live = !tokq_empty && !tokq_dead_reg[tokq_head] &&
      tokq_tag_reg[tokq_head] == rec_tag_reg[rd];
  wire flush = pop || head_dead;
  wire head_valid = rec_count != {(REC_W + 1) {1'b0}};
  wire read_issue = (state_reg == ST_IDLE || state_reg == ST_TRACK) && head_valid &&
      rec_sel_done_reg[rd] && token_live && !head_dead && fetch_reg < rec_n_tracks_reg[rd] &&
      {1'b0, pf_count_reg} + {2'b00, read_pending_reg} < PF_DEPTH[2:0];
  wire pf_push = read_pending_reg && !flush;
  // No track is taken while a complete frame waits for its vertex time
  wire load_track = state_reg == ST_TRACK && o_ready && !frame_end &&
      sent_reg != frame_tracks_reg && pf_count_reg != 2'd0;
  wire pf_pop = load_track;

  assign trk_rd_index = fetch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg <= {NCAND_W{1'b0}};
      read_pending_reg <= 1'b0;
      pf_wr_reg <= 2'd0;
      pf_rd_reg <= 2'd0;
      pf_count_reg <= 2'd0;
    end else if (flush) begin
      fetch_reg <= pop ? {NCAND_W{1'b0}} : fetch_reg;
      read_pending_reg <= 1'b0;
      pf_wr_reg <= 2'd0;
      pf_rd_reg <= 2'd0;
      pf_count_reg <= 2'd0;
    end else begin
      read_pending_reg <= read_issue;
      if (read_issue) begin
        fetch_reg <= fetch_reg + 1'b1;
      end
      if (pf_push) begin
        pf_wr_reg <= pf_wr_reg == PF_DEPTH[1:0] - 2'd1 ? 2'd0 : pf_wr_reg + 2'd1;
      end
      if (pf_pop) begin
        pf_rd_reg <= pf_rd_reg == PF_DEPTH[1:0] - 2'd1 ? 2'd0 : pf_rd_reg + 2'd1;
      end
      pf_count_reg <= pf_count_reg + {1'b0, pf_push} - {1'b0, pf_pop};
    end
  end

  always @(posedge clk) begin
    if (pf_push) begin
      pf_data_reg[pf_wr_reg] <= trk_rd_data;
    end
  end

  // BEATS
  wire [OUT_DATA_W-1:0] header_beat;
  wire [OUT_DATA_W-1:0] trailer_beat;
  wire [OUT_DATA_W-1:0] abort_beat;
  wire [NCAND_W-1:0] head_tracks = rec_sel_done_reg[rd] ? rec_n_tracks_reg[rd] : {NCAND_W{1'b0}};
  wire [EVF_W-1:0] head_flags = rec_sel_done_reg[rd] ? rec_flags_reg[rd] : {EVF_W{1'b0}};
  wire [NCAND_W-1:0] cut = frame_tracks_reg - sent_reg;
  wire head_vtx = rec_vtx_done_reg[rd];

  assign header_beat[OHDR_EVENT_LSB+:EVENT_ID_W] = rec_event_id_reg[rd];
  assign header_beat[OHDR_BUNCH_LSB+:BUNCH_ID_W] = rec_bunch_id_reg[rd];
  assign header_beat[OHDR_STATUS_LSB+:STATUS_W] = rec_status_reg[rd];
  assign header_beat[OHDR_NTRACKS_LSB+:NCAND_W] = head_tracks;
  assign header_beat[OHDR_NCAND_LSB+:NCAND_W] = head_flags[EVF_NCAND_LSB+:NCAND_W];
  assign header_beat[OHDR_CAND_OVF_BIT] = head_flags[EVF_CAND_OVF_BIT];
  assign header_beat[OHDR_LIST_FULL_BIT] = head_flags[EVF_LIST_FULL_BIT];
  assign header_beat[OHDR_FIT_DROP_BIT] = head_flags[EVF_FIT_DROP_BIT];
  assign header_beat[OHDR_TRACK_OVF_BIT] = rec_sel_done_reg[rd] && rec_track_ovf_reg[rd];
  assign header_beat[OHDR_SAT_BIT] = rec_sel_done_reg[rd] && rec_sat_reg[rd];
  assign header_beat[OHDR_TAG_LSB+:TAG_W] = rec_tag_reg[rd];
  assign header_beat[OHDR_DROPPED_LSB+:CNT8_W] = rec_dropped_reg[rd];
  assign header_beat[OHDR_NSTUBS_LSB+:NSTUBS_W] = rec_n_stubs_reg[rd];
  assign header_beat[OHDR_NDROP_LSB+:CNT8_W] = rec_n_drop_reg[rd];
  assign header_beat[OHDR_NOVL_LSB+:CNT8_W] = rec_n_ovl_reg[rd];
  assign header_beat[OUT_DATA_W-1:OHDR_NOVL_LSB+CNT8_W] = {
    (OUT_DATA_W - OHDR_NOVL_LSB - CNT8_W) {1'b0}
  };

  assign trailer_beat[OTRL_NSENT_LSB+:NCAND_W] = sent_reg;
  assign trailer_beat[OTRL_NCUT_LSB+:NCAND_W] = cut;
  assign trailer_beat[OTRL_TRUNC_BIT] = cut != {NCAND_W{1'b0}};
  assign trailer_beat[OTRL_ABORT_BIT] = 1'b0;
  assign trailer_beat[OTRL_EVENT_LSB+:EVENT_ID_W] = rec_event_id_reg[rd];
  assign trailer_beat[OTRL_TAG_LSB+:TAG_W] = rec_tag_reg[rd];
  assign trailer_beat[OTRL_VTX_VALID_BIT] = head_vtx && rec_vtx_found_reg[rd];
  assign trailer_beat[OTRL_VTX_Z0_LSB+:VTX_Z0_W] = head_vtx ? rec_vtx_z0_reg[rd] : {VTX_Z0_W{1'b0}};
  assign trailer_beat[OTRL_VTX_SUM_LSB+:VTX_SUM_W] = head_vtx ? rec_vtx_sum_reg[rd] :
      {VTX_SUM_W{1'b0}};
  assign trailer_beat[OTRL_VTX_MASK_LSB+:N_TRACK] = head_vtx ? rec_vtx_mask_reg[rd] :
      {N_TRACK{1'b0}};
  assign trailer_beat[OUT_DATA_W-1:OTRL_VTX_MASK_LSB+OTRL_VTX_MASK_W] = {
    (OUT_DATA_W - OTRL_VTX_MASK_LSB - OTRL_VTX_MASK_W) {1'b0}
  };

  assign abort_beat = {{(OUT_DATA_W - 1) {1'b0}}, 1'b1} << OTRL_ABORT_BIT;

  // Mask bits past the tracks of a small configuration
  generate
    if (N_TRACK < OTRL_VTX_MASK_W) begin : g_mask_pad
      assign trailer_beat[OTRL_VTX_MASK_LSB+OTRL_VTX_MASK_W-1:OTRL_VTX_MASK_LSB+N_TRACK] = {
        (OTRL_VTX_MASK_W - N_TRACK) {1'b0}
      };
    end
  endgenerate

  // Lane status field past the lanes of a small configuration
  generate
    if (STATUS_W < OHDR_NTRACKS_LSB - OHDR_STATUS_LSB) begin : g_status_pad
      assign header_beat[OHDR_NTRACKS_LSB-1:OHDR_STATUS_LSB+STATUS_W] = {
        (OHDR_NTRACKS_LSB - OHDR_STATUS_LSB - STATUS_W) {1'b0}
      };
    end
  endgenerate

  // FRAME SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_RESUME;
      o_valid_reg <= 1'b0;
      sent_reg <= {NCAND_W{1'b0}};
      frame_tracks_reg <= {NCAND_W{1'b0}};
    end else begin
      if (o_ready) begin
        o_valid_reg <= 1'b0;
      end
      case (state_reg)
        ST_RESUME: begin
          if (frame_open_reg) begin
            o_valid_reg <= 1'b1;
            state_reg   <= ST_ABORT;
          end else begin
            state_reg <= ST_IDLE;
          end
        end
        ST_IDLE, ST_ABORT: begin
          if (load_header) begin
            o_valid_reg <= 1'b1;
            sent_reg <= {NCAND_W{1'b0}};
            frame_tracks_reg <= head_tracks;
            state_reg <= ST_TRACK;
          end else if (transfer) begin
            state_reg <= ST_IDLE;
          end
        end
        ST_TRACK: begin
          if (frame_end) begin
            o_valid_reg <= 1'b1;
            state_reg   <= ST_IDLE;
          end else if (load_track) begin
            o_valid_reg <= 1'b1;
            sent_reg <= sent_reg + 1'b1;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_RESUME) begin
      o_data_reg <= abort_beat;
      o_user_reg <= OBEAT_TRAILER;
    end else if (load_header) begin
      o_data_reg <= header_beat;
      o_user_reg <= OBEAT_HEADER;
    end else if (frame_end) begin
      o_data_reg <= trailer_beat;
      o_user_reg <= OBEAT_TRAILER;
    end else if (load_track) begin
      o_data_reg <= pf_data_reg[pf_rd_reg];
      o_user_reg <= OBEAT_TRACK;
    end
  end

  // Open frame at the receiver, kept through a reset of one domain alone
  always @(posedge clk) begin
    if (!frame_rst_n) begin
      frame_open_reg <= 1'b0;
    end else if (transfer && o_user_reg == OBEAT_HEADER) begin
      frame_open_reg <= 1'b1;
    end else if (transfer && o_user_reg == OBEAT_TRAILER) begin
      frame_open_reg <= 1'b0;
    end
  end

  // STATISTICS
  always @(posedge clk) begin
    if (!rst_n) begin
      stat_trunc <= 1'b0;
      stat_evt_drop <= 1'b0;
      stat_abort <= 1'b0;
      stat_track_sent <= 1'b0;
      stat_vtx <= 1'b0;
    end else begin
      stat_trunc <= transfer && o_user_reg == OBEAT_TRAILER && o_data_reg[OTRL_TRUNC_BIT];
      stat_evt_drop <= due_drop;
      stat_abort <= transfer && o_user_reg == OBEAT_TRAILER && o_data_reg[OTRL_ABORT_BIT];
      stat_track_sent <= transfer && o_user_reg == OBEAT_TRACK;
      stat_vtx <= transfer && o_user_reg == OBEAT_TRAILER && o_data_reg[OTRL_VTX_VALID_BIT];
    end
  end

endmodule
