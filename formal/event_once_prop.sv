// Formal wrapper for mtf_top: every lane event leaves once, in order, on time, within its frame.

module event_once_prop (
    clk,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tlast,
    m_axis_tready,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pick
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 9;
  localparam integer CYCLE_W = 10;
  localparam integer PHASE_W = 6;
  localparam integer RESET_CYCLES = 2;  // both resets low from the first cycle
  localparam integer LANE_START = 8;  // first cycle a lane may send
  localparam integer WIN_CLOSE = SKEW_MAX;  // last window phase after the slot centre
  localparam integer WIN_OPEN = EVENT_PERIOD - SKEW_MAX;  // first window phase before it
  localparam integer HEADER_DELAY = SLOT_START + D_OUT;  // slot centre to the output header
  localparam integer HEADER_PHASE = HEADER_DELAY % EVENT_PERIOD;
  localparam integer NTRACKS_W = 5;

  input logic clk;
  input logic [N_LANE*LANE_DATA_W-1:0] s_axis_tdata;
  input logic [N_LANE-1:0] s_axis_tvalid;
  input logic [N_LANE-1:0] s_axis_tlast;
  input logic m_axis_tready;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  input logic pick;  // selects the tracked event at its lane 0 header

  logic rst_n;
  logic [N_LANE-1:0] s_axis_tready;
  logic [OUT_DATA_W-1:0] m_axis_tdata;
  logic [OUT_USER_W-1:0] m_axis_tuser;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  mtf_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // RESET
  // Both resets once, at power-up.
  logic [CYCLE_W-1:0] cycle_reg = '0;

  always_ff @(posedge clk) begin
    if (cycle_reg != '1) cycle_reg <= cycle_reg + 1'b1;
  end

  assign rst_n = cycle_reg >= CYCLE_W'(RESET_CYCLES);

  // APB
  // Any legal APB4 sequence, idle during reset. The enable must be set by
  // the first lane cycle, and CTRL is left alone after it, so the slot timer
  // never unlocks.
  logic apb_setup_reg = 1'b0;
  logic apb_wait_reg = 1'b0;
  logic [APB_ADDR_W+32+4+3:0] apb_hold_reg;
  logic [APB_ADDR_W+32+4+3:0] apb_now;

  assign apb_now = {pwrite, paddr, pwdata, pstrb, pprot};

  always_ff @(posedge clk) begin
    apb_setup_reg <= psel && !penable;
    apb_wait_reg <= psel && penable && !pready;
    apb_hold_reg <= apb_now;
  end

  always_comb begin
    if (!rst_n || cycle_reg < CYCLE_W'(RESET_CYCLES + 2)) assume (!psel);
    if (apb_setup_reg || apb_wait_reg) assume (psel && penable && apb_now == apb_hold_reg);
    else assume (!penable);
    if (cycle_reg >= CYCLE_W'(LANE_START)) assume (u_dut.cfg_en && !u_dut.cfg_relock);
  end

  // SLOT GRID
  // The first header locks the grid, with phase 0 at the slot centre. Each
  // lane sends at most one header per window and only inside windows, and
  // lane 0 sends one in every window, so every slot releases its event and
  // lane 0 wins the ID vote. Other beats are free.
  logic [N_LANE-1:0] header_in;
  logic locked_reg;
  logic [PHASE_W-1:0] phase_reg;
  logic [3:0] slot_reg;  // slot index of the centre last passed
  logic [N_LANE-1:0] seen_reg;  // lanes with a header in the open window
  logic in_window;
  logic window_close;
  logic [PHASE_W-1:0] phase;

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_header_in
    assign header_in[lane] = s_axis_tvalid[lane] && s_axis_tready[lane] &&
        s_axis_tdata[lane*LANE_DATA_W+62+:2] == 2'b01;
  end

  assign phase = locked_reg ? phase_reg : '0;
  assign in_window = !locked_reg || phase <= PHASE_W'(WIN_CLOSE) || phase >= PHASE_W'(WIN_OPEN);
  assign window_close = locked_reg && phase_reg == PHASE_W'(WIN_CLOSE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      phase_reg <= '0;
      slot_reg <= '0;
      seen_reg <= '0;
    end else begin
      if (header_in != '0 && !locked_reg) begin
        locked_reg <= 1'b1;
        phase_reg  <= PHASE_W'(1);
      end else if (locked_reg) begin
        phase_reg <= phase_reg == PHASE_W'(EVENT_PERIOD - 1) ? '0 : phase_reg + 1'b1;
        if (phase_reg == PHASE_W'(EVENT_PERIOD - 1)) slot_reg <= slot_reg + 1'b1;
      end
      if (locked_reg && phase_reg == PHASE_W'(WIN_OPEN - 1)) seen_reg <= '0;
      else seen_reg <= seen_reg | header_in;
    end
  end

  always_comb begin
    if (!rst_n || cycle_reg < CYCLE_W'(LANE_START)) assume (s_axis_tvalid == '0);
    for (int lane = 0; lane < N_LANE; lane++) begin
      if (header_in[lane]) assume (in_window && !seen_reg[lane]);
    end
    if (window_close) assume (seen_reg[0] || header_in[0]);
  end

  // OUTPUT BEATS
  logic header_out;
  logic track_out;
  logic trailer_out;
  logic [TAG_W-1:0] header_tag;
  logic [TAG_W-1:0] trailer_tag;
  logic [CNT8_W-1:0] header_dropped;
  logic [NTRACKS_W-1:0] header_tracks;

  assign header_out = m_axis_tvalid && m_axis_tuser == OBEAT_HEADER;
  assign track_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRACK;
  assign trailer_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRAILER;
  assign header_tag = m_axis_tdata[OHDR_TAG_LSB+:TAG_W];
  assign trailer_tag = m_axis_tdata[OTRL_TAG_LSB+:TAG_W];
  assign header_dropped = m_axis_tdata[OHDR_DROPPED_LSB+:CNT8_W];
  assign header_tracks = m_axis_tdata[OHDR_NTRACKS_LSB+:NTRACKS_W];

  // FRAMES
  logic frame_open_reg;
  logic first_header_reg;
  logic [TAG_W-1:0] frame_tag_reg;
  logic [NTRACKS_W-1:0] beats_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open_reg <= 1'b0;
      first_header_reg <= 1'b1;
      beats_reg <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      if (header_out) begin
        frame_open_reg <= 1'b1;
        first_header_reg <= 1'b0;
        frame_tag_reg <= header_tag;
        beats_reg <= '0;
      end
      if (track_out) beats_reg <= beats_reg + 1'b1;
      if (trailer_out) frame_open_reg <= 1'b0;
    end
  end

  header_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !header_out || header_tag ==
      (first_header_reg ? TAG_W'(0) : frame_tag_reg + 1'b1) + TAG_W'(header_dropped));
  header_closes_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_out && frame_open_reg));
  header_track_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !header_out || header_tracks <= NTRACKS_W'(N_TRACK));
  track_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !track_out || frame_open_reg);
  trailer_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !trailer_out || frame_open_reg);
  trailer_tag_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      !trailer_out || trailer_tag == frame_tag_reg);
  trailer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !trailer_out || m_axis_tdata[OTRL_NSENT_LSB+:NTRACKS_W] == beats_reg);
  trailer_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axis_tvalid || m_axis_tlast == (m_axis_tuser == OBEAT_TRAILER));

  // OUTPUT FRAME INVARIANTS
  // The frame state of mtf_out against the frame seen at the port, so that
  // the frame checks close by induction. They are proved with them.
  localparam [2:0] OUT_RESUME = 3'd0;
  localparam [2:0] OUT_IDLE = 3'd1;
  localparam [2:0] OUT_TRACK = 3'd2;
  localparam integer RECORD_PTR_W = $clog2(RECORD_DEPTH) + 1;
  localparam integer DUE_DEPTH = 8;  // due queue of mtf_out in the small configuration
  localparam integer DUE_PTR_W = $clog2(DUE_DEPTH) + 1;

  logic [1:0] sync_expected;
  logic [RECORD_PTR_W-1:0] record_count;
  logic [RECORD_PTR_W-1:0] due_count;
  logic [RECORD_PTR_W-1:0] stored_waiting;
  logic [DUE_PTR_W-1:0] due_queue_count;
  logic [TAG_W-1:0] head_tag;
  logic held_header;
  logic held_trailer;
  logic held_track;

  assign sync_expected = cycle_reg == CYCLE_W'(RESET_CYCLES) ? 2'b00 :
      cycle_reg == CYCLE_W'(RESET_CYCLES + 1) ? 2'b01 : 2'b11;
  assign record_count = u_dut.u_out.rec_wr_reg - u_dut.u_out.rec_rd_reg;
  assign due_count = u_dut.u_out.rec_due_reg - u_dut.u_out.rec_rd_reg;
  assign due_queue_count = u_dut.u_out.dueq_wr_reg - u_dut.u_out.dueq_rd_reg;
  assign head_tag = u_dut.u_out.rec_tag_reg[u_dut.u_out.rec_rd_reg[RECORD_PTR_W-2:0]];
  assign held_header = u_dut.u_out.o_valid_reg && u_dut.u_out.o_user_reg == OBEAT_HEADER;
  assign held_trailer = u_dut.u_out.o_valid_reg && u_dut.u_out.o_user_reg == OBEAT_TRAILER;
  assign held_track = u_dut.u_out.o_valid_reg && u_dut.u_out.o_user_reg == OBEAT_TRACK;

  // Stored records still waiting in the due queue
  always_comb begin
    stored_waiting = '0;
    for (int entry = 0; entry < DUE_DEPTH; entry++) begin
      if (DUE_PTR_W'(entry) < due_queue_count &&
          u_dut.u_out.dueq_stored_reg[(u_dut.u_out.dueq_rd_reg + DUE_PTR_W'(entry)) % DUE_DEPTH]) begin
        stored_waiting = stored_waiting + 1'b1;
      end
    end
  end

  inv_reset_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_dp_reset_sync.stage_reg == sync_expected &&
      u_dut.u_reg_reset_sync.stage_reg == sync_expected);
  inv_open_flag :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.u_out.frame_open_reg == frame_open_reg);
  inv_due_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_queue_count <= DUE_PTR_W'(DUE_DEPTH) &&
      stored_waiting == u_dut.u_out.rec_wr_reg - u_dut.u_out.rec_due_reg);
  inv_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_count <= RECORD_PTR_W'(RECORD_DEPTH) && due_count <= record_count);
  inv_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_out.state_reg != OUT_RESUME || (!u_dut.u_out.o_valid_reg && !frame_open_reg));
  inv_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_out.state_reg != OUT_IDLE ||
      (u_dut.u_out.o_valid_reg ? held_trailer && frame_open_reg &&
       u_dut.u_out.o_data_reg[OTRL_TAG_LSB+:TAG_W] == frame_tag_reg : !frame_open_reg));
  inv_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_out.state_reg != OUT_TRACK ||
      (due_count != '0 && (held_header ?
       !frame_open_reg && u_dut.u_out.o_data_reg[OHDR_TAG_LSB+:TAG_W] == head_tag :
       frame_open_reg && frame_tag_reg == head_tag && (held_track || !u_dut.u_out.o_valid_reg))));
  inv_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_out.state_reg == OUT_RESUME || u_dut.u_out.state_reg == OUT_IDLE ||
      u_dut.u_out.state_reg == OUT_TRACK);

  // TRACK COUNT INVARIANTS
  // Every count that can reach a header is at most N_TRACK, from the event
  // queue of mtf_track_sel to the output register.
  localparam integer SELECT_DEPTH = 4;  // event queue of mtf_track_sel
  localparam integer SELECT_PTR_W = $clog2(SELECT_DEPTH) + 1;

  logic [SELECT_PTR_W-1:0] select_waiting;
  logic [SELECT_PTR_W-1:0] select_open;
  logic select_counts_ok;
  logic record_counts_ok;

  assign select_waiting = u_dut.u_track_sel.evq_wr_reg - u_dut.u_track_sel.evq_iss_reg;
  assign select_open = u_dut.u_track_sel.evq_col_reg - u_dut.u_track_sel.evq_iss_reg;

  always_comb begin
    select_counts_ok = 1'b1;
    for (int entry = 0; entry < SELECT_DEPTH; entry++) begin
      if (SELECT_PTR_W'((entry - u_dut.u_track_sel.evq_iss_reg) % SELECT_DEPTH) < select_waiting &&
          u_dut.u_track_sel.evq_done_reg[entry] &&
          u_dut.u_track_sel.evq_n_tracks_reg[entry] > NCAND_W'(N_TRACK)) begin
        select_counts_ok = 1'b0;
      end
    end
    record_counts_ok = 1'b1;
    for (int entry = 0; entry < RECORD_DEPTH; entry++) begin
      if (RECORD_PTR_W'((entry - u_dut.u_out.rec_rd_reg) % RECORD_DEPTH) < record_count &&
          u_dut.u_out.rec_sel_done_reg[entry] &&
          u_dut.u_out.rec_n_tracks_reg[entry] > NCAND_W'(N_TRACK)) begin
        record_counts_ok = 1'b0;
      end
    end
  end

  inv_select_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_waiting <= SELECT_PTR_W'(SELECT_DEPTH) && select_open <= select_waiting);
  inv_select_counts :
  assert property (@(posedge clk) disable iff (!rst_n) select_counts_ok);
  inv_select_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.u_track_sel.m_sel_valid || u_dut.u_track_sel.m_sel_n_tracks <= NCAND_W'(N_TRACK));
  inv_record_counts :
  assert property (@(posedge clk) disable iff (!rst_n) record_counts_ok);
  inv_held_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !held_header ||
      u_dut.u_out.o_data_reg[OHDR_NTRACKS_LSB+:NCAND_W] <= NCAND_W'(N_TRACK));

  // HEADERS ON THE GRID
  // With tready high since reset, a header leaves only in the cycle due for
  // some slot, and every frame runs without a gap.
  logic ready_reg;
  logic [CYCLE_W-1:0] since_lock_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b1;
      since_lock_reg <= '0;
    end else begin
      ready_reg <= ready_reg && m_axis_tready;
      if ((locked_reg || header_in != '0) && since_lock_reg != '1) begin
        since_lock_reg <= since_lock_reg + 1'b1;
      end
    end
  end

  header_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ready_reg && header_out) || (locked_reg && phase_reg == PHASE_W'(HEADER_PHASE) &&
                                     since_lock_reg >= CYCLE_W'(HEADER_DELAY)));
  frame_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ready_reg && frame_open_reg) || (track_out || trailer_out));

  // TRACKED EVENT
  // The lane 0 header of the tracked slot gives the IDs. Its frame header is
  // on the port HEADER_DELAY cycles after the slot centre, with the slot
  // index as tag, its tracks follow and its trailer closes the frame.
  logic take;
  logic track_reg;
  logic tracked_reg;
  logic [AGE_W-1:0] age_reg;
  logic [AGE_W-1:0] due_reg;
  logic [TAG_W-1:0] tag_reg;
  logic [EVENT_ID_W-1:0] event_id_reg;
  logic [BUNCH_ID_W-1:0] bunch_id_reg;
  logic [NTRACKS_W-1:0] tracks_reg;
  logic early;  // header before the slot centre
  logic own_header;

  assign take = header_in[0] && pick && !tracked_reg;
  assign early = locked_reg && phase >= PHASE_W'(WIN_OPEN);
  assign own_header = header_out && header_tag == tag_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_reg <= 1'b0;
      tracked_reg <= 1'b0;
      age_reg <= '0;
    end else begin
      if (take) begin
        track_reg <= 1'b1;
        tracked_reg <= 1'b1;
        age_reg <= AGE_W'(1);
        due_reg <= early ? AGE_W'(HEADER_DELAY + EVENT_PERIOD) - AGE_W'(phase) :
            AGE_W'(HEADER_DELAY) - AGE_W'(phase);
        tag_reg <= early ? TAG_W'(slot_reg + 1'b1) : TAG_W'(slot_reg);
        event_id_reg <= s_axis_tdata[HDR_EVENT_LSB+:EVENT_ID_W];
        bunch_id_reg <= s_axis_tdata[HDR_BUNCH_LSB+:BUNCH_ID_W];
      end else if (track_reg && age_reg != '1) begin
        age_reg <= age_reg + 1'b1;
      end
      if (track_reg && own_header && age_reg == due_reg) tracks_reg <= header_tracks;
    end
  end

  header_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && own_header) || age_reg >= due_reg);
  header_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && ready_reg && age_reg == due_reg) ||
      (own_header && m_axis_tdata[OHDR_EVENT_LSB+:EVENT_ID_W] == event_id_reg &&
       m_axis_tdata[OHDR_BUNCH_LSB+:BUNCH_ID_W] == bunch_id_reg));
  tracks_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && ready_reg && age_reg > due_reg &&
        age_reg <= due_reg + AGE_W'(tracks_reg)) || track_out);
  trailer_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && ready_reg && age_reg == due_reg + AGE_W'(tracks_reg) + 1'b1) ||
      (trailer_out && trailer_tag == tag_reg &&
       m_axis_tdata[OTRL_NSENT_LSB+:NTRACKS_W] == tracks_reg));

endmodule
