// Formal wrapper for mtf_top with the units replaced by their contracts: every lane event leaves once, in order, on time.

module event_once_prop #(
    parameter bit FREE_TIMER = 1'b0  // CTRL and lanes free, slot-grid checks left out
) (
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
    pick,
    restart,
    restart_regs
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
  localparam integer RECORD_TO_HEADER = D_OUT_F - T_RECORD;  // record to its header
  localparam integer VTX_AFTER = D_VTX - D_OUT;  // header to the earliest trailer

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
  input logic restart;  // reset from the next cycle on
  input logic restart_regs;  // the reset is of presetn as well

  logic rst_n;
  logic presetn;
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
      .presetn      (presetn),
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
  // Both resets at power-up. Afterwards a reset can come in any cycle, of
  // rst_n alone or of both inputs, for RESET_CYCLES cycles, and the slot
  // grid starts again from the next header.
  logic [CYCLE_W-1:0] cycle_reg = '0;  // cycles since the last reset
  logic powered_reg = 1'b0;  // past the power-up reset and the idle APB cycles
  logic regs_reset_reg;  // the last reset was of both inputs

  always_ff @(posedge clk) begin
    if (restart) cycle_reg <= '0;
    else if (cycle_reg != '1) cycle_reg <= cycle_reg + 1'b1;
    if (cycle_reg == CYCLE_W'(RESET_CYCLES + 1)) powered_reg <= 1'b1;
    if (restart) regs_reset_reg <= restart_regs;
  end

  assign rst_n = cycle_reg >= CYCLE_W'(RESET_CYCLES);
  assign presetn = rst_n || (powered_reg && !regs_reset_reg);

  // The output port is checked from the release of the synchronized
  // datapath reset on, because the contract of mtf_out holds from then.
  logic dp_rst_n;

  assign dp_rst_n = u_dut.dp_rst_n;

  // APB
  // Any legal APB4 sequence, idle during the power-up reset. A transfer under
  // way at a later reset is held through it. The enable must be set by the
  // first lane cycle after a reset of the registers, and CTRL is left alone
  // after it, so the slot timer unlocks only in a reset.
  logic apb_setup_reg = 1'b0;
  logic apb_wait_reg = 1'b0;
  logic [APB_ADDR_W+32+4+3:0] apb_hold_reg;
  logic [APB_ADDR_W+32+4+3:0] apb_now;
  logic enabled_reg = 1'b0;

  assign apb_now = {pwrite, paddr, pwdata, pstrb, pprot};

  always_ff @(posedge clk) begin
    apb_setup_reg <= psel && !penable;
    apb_wait_reg <= psel && penable && !pready;
    apb_hold_reg <= apb_now;
    if (restart && restart_regs) enabled_reg <= 1'b0;
    else if (cycle_reg >= CYCLE_W'(LANE_START)) enabled_reg <= 1'b1;
  end

  always_comb begin
    if (!powered_reg) assume (!psel);
    if (apb_setup_reg || apb_wait_reg) assume (psel && penable && apb_now == apb_hold_reg);
    else assume (!penable);
    if (!FREE_TIMER && (enabled_reg || cycle_reg >= CYCLE_W'(LANE_START))) begin
      assume (u_dut.cfg_en && !u_dut.cfg_relock);
    end
  end

  // SLOT GRID
  // The first header locks the grid, with phase 0 at the slot centre. Each
  // lane sends at most one header per window and only inside windows, and
  // lane 0 sends one in every window, so every slot releases its event and
  // lane 0 wins the ID vote. Other beats are free. The lanes are idle in
  // reset, and until the enable is set after a reset of the registers.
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

  // With a free timer every lane beat is free.
  if (!FREE_TIMER) begin : g_grid_lanes
    always_comb begin
      if (!dp_rst_n || (!enabled_reg && cycle_reg < CYCLE_W'(LANE_START))) begin
        assume (s_axis_tvalid == '0);
      end
      for (int lane = 0; lane < N_LANE; lane++) begin
        if (header_in[lane]) assume (in_window && !seen_reg[lane]);
      end
      if (window_close) assume (seen_reg[0] || header_in[0]);
    end
  end

  // OUTPUT BEATS
  logic header_out;
  logic track_out;
  logic trailer_out;
  logic abort_out;
  logic [TAG_W-1:0] header_tag;
  logic [TAG_W-1:0] trailer_tag;
  logic [CNT8_W-1:0] header_dropped;
  logic [NTRACKS_W-1:0] header_tracks;

  assign header_out = m_axis_tvalid && m_axis_tuser == OBEAT_HEADER;
  assign track_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRACK;
  assign trailer_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRAILER;
  assign abort_out = trailer_out && m_axis_tdata[OTRL_ABORT_BIT];
  assign header_tag = m_axis_tdata[OHDR_TAG_LSB+:TAG_W];
  assign trailer_tag = m_axis_tdata[OTRL_TAG_LSB+:TAG_W];
  assign header_dropped = m_axis_tdata[OHDR_DROPPED_LSB+:CNT8_W];
  assign header_tracks = m_axis_tdata[OHDR_NTRACKS_LSB+:NTRACKS_W];

  // FRAMES
  // The receiver keeps its open frame through a reset of rst_n alone. It is
  // closed by a trailer or by both reset inputs low together.
  logic frame_open_reg;
  logic first_header_reg;
  logic after_reset_reg;  // no beat accepted since reset
  logic [TAG_W-1:0] frame_tag_reg;
  logic [NTRACKS_W-1:0] frame_tracks_reg;
  logic [NTRACKS_W-1:0] beats_reg;

  always_ff @(posedge clk) begin
    if (!rst_n && !presetn) begin
      frame_open_reg <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      if (header_out) frame_open_reg <= 1'b1;
      if (trailer_out) frame_open_reg <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      first_header_reg <= 1'b1;
      after_reset_reg <= 1'b1;
      beats_reg <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      after_reset_reg <= 1'b0;
      if (header_out) begin
        first_header_reg <= 1'b0;
        frame_tag_reg <= header_tag;
        frame_tracks_reg <= header_tracks;
        beats_reg <= '0;
      end
      if (track_out) beats_reg <= beats_reg + 1'b1;
    end
  end

  // DROPPED saturates at 255, after which the tag gap is no longer counted.
  header_in_order :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !header_out || header_dropped == '1 || header_tag ==
      (first_header_reg ? TAG_W'(0) : frame_tag_reg + 1'b1) + TAG_W'(header_dropped));
  header_closes_frame :
  assert property (@(posedge clk) disable iff (!dp_rst_n) !(header_out && frame_open_reg));
  header_track_cap :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !header_out || header_tracks <= NTRACKS_W'(N_TRACK));
  track_in_frame :
  assert property (@(posedge clk) disable iff (!dp_rst_n) !track_out || frame_open_reg);
  trailer_in_frame :
  assert property (@(posedge clk) disable iff (!dp_rst_n) !trailer_out || frame_open_reg);
  trailer_tag_matches :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !trailer_out || abort_out || trailer_tag == frame_tag_reg);
  trailer_count :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !trailer_out || abort_out || m_axis_tdata[OTRL_NSENT_LSB+:NTRACKS_W] == beats_reg);
  // A frame cut by a reset is closed by an abort trailer before anything else
  abort_first :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !(m_axis_tvalid && after_reset_reg && frame_open_reg) || abort_out);
  abort_after_reset :
  assert property (@(posedge clk) disable iff (!dp_rst_n) !abort_out || after_reset_reg);
  trailer_last :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !m_axis_tvalid || m_axis_tlast == (m_axis_tuser == OBEAT_TRAILER));

  // HEADERS ON THE GRID
  // With tready high since reset, a header leaves only in the cycle due for
  // some slot, and every frame runs without a gap, except that its trailer
  // waits for S + D_VTX, VTX_AFTER cycles after the header.
  localparam integer SINCE_W = $clog2(VTX_AFTER + 1);

  logic ready_reg;
  logic [CYCLE_W-1:0] since_lock_reg;
  logic [SINCE_W-1:0] since_header_reg;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) since_header_reg <= SINCE_W'(VTX_AFTER);
    else if (m_axis_tvalid && m_axis_tready && header_out) since_header_reg <= SINCE_W'(1);
    else if (since_header_reg != SINCE_W'(VTX_AFTER)) since_header_reg <= since_header_reg + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      ready_reg <= 1'b1;
      since_lock_reg <= '0;
    end else begin
      ready_reg <= ready_reg && m_axis_tready;
      if ((locked_reg || header_in != '0) && since_lock_reg != '1) begin
        since_lock_reg <= since_lock_reg + 1'b1;
      end
    end
  end

  if (!FREE_TIMER) begin : g_grid_header
    header_on_grid :
    assert property (@(posedge clk) disable iff (!dp_rst_n)
        !(ready_reg && header_out) || (locked_reg && phase_reg == PHASE_W'(HEADER_PHASE) &&
                                       since_lock_reg >= CYCLE_W'(HEADER_DELAY)));
  end

  frame_no_gap :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !(ready_reg && frame_open_reg && !after_reset_reg) || (track_out || trailer_out) ||
      (beats_reg == frame_tracks_reg && since_header_reg != SINCE_W'(VTX_AFTER)));
  trailer_on_time :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !(ready_reg && frame_open_reg && !after_reset_reg && beats_reg == frame_tracks_reg &&
        since_header_reg == SINCE_W'(VTX_AFTER)) || trailer_out);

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
  logic [AGE_W-1:0] trailer_after;  // header to trailer

  assign trailer_after = AGE_W'(tracks_reg) + 1'b1 > AGE_W'(VTX_AFTER) ?
      AGE_W'(tracks_reg) + 1'b1 : AGE_W'(VTX_AFTER);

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

  if (!FREE_TIMER) begin : g_tracked
    // A header held under a long stall can carry the same tag as an event 16
    // slots later, so the order in time is checked with tready high.
    header_not_early :
    assert property (@(posedge clk) disable iff (!dp_rst_n)
        !(track_reg && ready_reg && own_header) || age_reg >= due_reg);
    header_on_time :
    assert property (@(posedge clk) disable iff (!dp_rst_n)
        !(track_reg && ready_reg && age_reg == due_reg) ||
        (own_header && m_axis_tdata[OHDR_EVENT_LSB+:EVENT_ID_W] == event_id_reg &&
         m_axis_tdata[OHDR_BUNCH_LSB+:BUNCH_ID_W] == bunch_id_reg));
    tracks_follow :
    assert property (@(posedge clk) disable iff (!dp_rst_n)
        !(track_reg && ready_reg && age_reg > due_reg &&
          age_reg <= due_reg + AGE_W'(tracks_reg)) || track_out);
    trailer_follows :
    assert property (@(posedge clk) disable iff (!dp_rst_n)
        !(track_reg && ready_reg && age_reg == due_reg + trailer_after) ||
        (trailer_out && trailer_tag == tag_reg &&
         m_axis_tdata[OTRL_NSENT_LSB+:NTRACKS_W] == tracks_reg));
  end

  // CHAIN INVARIANTS
  // The history registers of neighbouring contracts follow the same markers,
  // so they are tied here to make the contract checks k-inductive.
  localparam integer FMT_HIST = L_FMT;
  localparam integer RAW_HIST = L_FMT + T_CLOSE - 1;  // link_rx history, raw start to close
  localparam integer BUF_HIST = T_REPLAY + N_STUB;  // stub_buf history
  localparam integer HT_HIST = T_CAND_READY;

  logic raw_in_flight;  // a raw start not yet through stub_fmt

  assign raw_in_flight = u_dut.u_link_rx_contract.start_hist_reg[FMT_HIST:1] != '0;

  always_comb begin
    if (dp_rst_n) begin
      inv_fmt_in : assert (
          u_dut.u_stub_fmt_contract.in_started_reg == u_dut.u_link_rx_contract.out_started_reg &&
          u_dut.u_stub_fmt_contract.in_since_reg == u_dut.u_link_rx_contract.out_since_reg &&
          u_dut.u_stub_fmt_contract.in_tag_reg == u_dut.u_link_rx_contract.out_tag_reg &&
          u_dut.u_stub_fmt_contract.start_hist_reg ==
          u_dut.u_link_rx_contract.start_hist_reg[FMT_HIST:1]);
      inv_buf_in : assert (
          u_dut.u_stub_buf_contract.in_started_reg == u_dut.u_stub_fmt_contract.out_started_reg &&
          u_dut.u_stub_buf_contract.in_since_reg == u_dut.u_stub_fmt_contract.out_since_reg &&
          u_dut.u_stub_buf_contract.in_tag_reg == u_dut.u_stub_fmt_contract.out_tag_reg &&
          u_dut.u_stub_buf_contract.start_hist_reg[RAW_HIST-FMT_HIST:1] ==
          u_dut.u_link_rx_contract.start_hist_reg[RAW_HIST:FMT_HIST+1]);
      inv_ht_in : assert (
          u_dut.u_ht_contract.in_started_reg == u_dut.u_stub_buf_contract.in_started_reg &&
          u_dut.u_ht_contract.in_since_reg == u_dut.u_stub_buf_contract.in_since_reg &&
          u_dut.u_ht_contract.in_tag_reg == u_dut.u_stub_buf_contract.in_tag_reg &&
          u_dut.u_ht_contract.start_hist_reg == u_dut.u_stub_buf_contract.start_hist_reg[HT_HIST:1]);
      inv_raw_tag : assert (u_dut.u_link_rx_contract.out_started_reg ?
          u_dut.u_link_rx_contract.out_tag_reg ==
          (u_dut.u_stub_fmt_contract.out_started_reg ? u_dut.u_stub_fmt_contract.out_tag_reg : '1) +
          TAG_W'(raw_in_flight) :
          !u_dut.u_stub_fmt_contract.out_started_reg && !raw_in_flight);
      inv_raw_first : assert (!u_dut.u_link_rx_contract.out_started_reg ||
                              u_dut.u_stub_fmt_contract.out_started_reg || raw_in_flight);
      inv_raw_once : assert ((u_dut.u_link_rx_contract.start_hist_reg &
                              (u_dut.u_link_rx_contract.start_hist_reg - 1'b1)) == '0);
      inv_cand_seen : assert (
          u_dut.u_stub_collect_contract.last_seen_reg == u_dut.u_ht_contract.out_started_reg &&
          (!u_dut.u_stub_collect_contract.last_seen_reg ||
           (u_dut.u_stub_collect_contract.last_tag_reg == u_dut.u_ht_contract.out_tag_reg &&
            u_dut.u_stub_collect_contract.last_age_reg != '0)));
      inv_cand_last : assert (
          (u_dut.u_stub_collect_contract.last_seen_reg &&
           u_dut.u_stub_collect_contract.last_age_reg == 8'd1) ==
          u_dut.u_stub_buf_contract.start_hist_reg[T_CAND_READY+1]);
      inv_cand_tag : assert (!u_dut.u_stub_buf_contract.start_hist_reg[T_CAND_READY+1] ||
          u_dut.u_stub_collect_contract.last_tag_reg ==
          u_dut.u_stub_buf_contract.tag_hist_reg[T_CAND_READY+1]);
      inv_grid_flags : assert (!(u_dut.u_rz_filter_contract.last_seen_reg &&
          u_dut.u_rz_filter_contract.last_age_reg > 8'(T_JEV - T_LIST_DONE + 1)) ||
          u_dut.u_kf_contract.last_flags_reg == u_dut.u_rz_filter_contract.last_flags_reg);
    end
  end

  for (genvar age = 1; age <= RAW_HIST; age++) begin : g_raw_age
    always_comb begin
      if (dp_rst_n) begin
        inv_raw_since : assert (!u_dut.u_link_rx_contract.start_hist_reg[age] ||
            (u_dut.u_link_rx_contract.out_started_reg &&
             u_dut.u_link_rx_contract.out_since_reg <= 8'(age)));
      end
    end
  end

  for (genvar age = 1; age <= BUF_HIST; age++) begin : g_buf_age
    localparam integer LAST = age + EVENT_PERIOD - 1 < BUF_HIST ? age + EVENT_PERIOD - 1 : BUF_HIST;

    always_comb begin
      if (dp_rst_n) begin
        inv_buf_since : assert (!u_dut.u_stub_buf_contract.start_hist_reg[age] ||
            (u_dut.u_stub_buf_contract.in_started_reg &&
             u_dut.u_stub_buf_contract.in_since_reg <= 8'(age)));
        if (age < BUF_HIST) begin
          inv_buf_apart : assert (!u_dut.u_stub_buf_contract.start_hist_reg[age] ||
              u_dut.u_stub_buf_contract.start_hist_reg[LAST:age+1] == '0);
        end
        if (age <= HT_HIST) begin
          inv_ht_tag : assert (!u_dut.u_stub_buf_contract.start_hist_reg[age] ||
              u_dut.u_ht_contract.tag_hist_reg[age] == u_dut.u_stub_buf_contract.tag_hist_reg[age]);
        end
      end
    end
  end

  for (genvar since = 1; since < EVENT_PERIOD; since++) begin : g_cand_since
    always_comb begin
      if (dp_rst_n) begin
        inv_cand_apart : assert (!(u_dut.u_stub_collect_contract.last_seen_reg &&
            u_dut.u_stub_collect_contract.last_age_reg == 8'(since)) ||
            u_dut.u_ht_contract.start_hist_reg[HT_HIST:EVENT_PERIOD+1+since] == '0);
      end
    end
  end

  // GRID INVARIANTS
  // Every slot releases an event, so the history of every contract is a
  // function of the grid. FIRST_<marker> is the number of cycles from the
  // lock to the first cycle after the first such marker.
  localparam integer FIRST_RAW = SLOT_START + L_IN - L_FMT + 1;
  localparam integer FIRST_FS = FIRST_RAW + L_FMT;
  localparam integer FIRST_REC = FIRST_FS + T_RECORD;
  localparam integer FIRST_CAND = FIRST_FS + T_CAND_READY;
  localparam integer FIRST_CEV = FIRST_FS + T_LIST_DONE - 1;
  localparam integer FIRST_JEV = FIRST_FS + T_JEV;
  localparam integer FIRST_KEV = FIRST_FS + T_FIT_DEADLINE;
  localparam integer FIRST_VEV = FIRST_FS + T_VTX_EV;
  localparam integer OUT_DEPTH = (RECORD_TO_HEADER + VTX_AFTER + EVENT_PERIOD - 1) / EVENT_PERIOD;
  localparam integer SEL_DEPTH = (T_SEL_DONE - T_FIT_DEADLINE + EVENT_PERIOD - 1) / EVENT_PERIOD;

  function automatic logic grid_seen(input logic [CYCLE_W-1:0] since, input integer first,
                                     input integer entry);
    return since >= CYCLE_W'(first + EVENT_PERIOD * entry);
  endfunction

  function automatic logic [8:0] grid_age(input logic [PHASE_W-1:0] now, input integer first,
                                          input integer entry);
    integer offset;
    offset = first % EVENT_PERIOD;
    return 9'(now >= PHASE_W'(offset) ? int'(now) - offset + 1 : int'(now) - offset + 1 + EVENT_PERIOD)
        + 9'(EVENT_PERIOD * entry);
  endfunction

  function automatic logic [TAG_W-1:0] grid_tag(input logic [PHASE_W-1:0] now,
                                                input logic [TAG_W-1:0] slot, input integer first,
                                                input integer entry);
    integer offset;
    offset = first % EVENT_PERIOD;
    return slot - TAG_W'(first / EVENT_PERIOD) - TAG_W'(now >= PHASE_W'(offset) ? 0 : 1) -
        TAG_W'(entry);
  endfunction

  if (!FREE_TIMER) begin : g_grid_inv
    logic [CYCLE_W-1:0] since;
    logic grid_held;

    assign since = locked_reg ? since_lock_reg : '0;
    assign grid_held = u_dut.u_link_rx_contract.grid_ok_reg;

    always_comb begin
      if (dp_rst_n) begin
        inv_grid_model : assert (grid_held &&
            u_dut.u_link_rx_contract.locked_reg == locked_reg &&
            u_dut.u_link_rx_contract.phase_reg == phase_reg &&
            u_dut.u_link_rx_contract.slot_reg == slot_reg &&
            u_dut.u_link_rx_contract.seen_reg == seen_reg);
        inv_grid_since : assert (phase_reg < PHASE_W'(EVENT_PERIOD) && (locked_reg ?
            (since_lock_reg == '1 || (since_lock_reg % EVENT_PERIOD == CYCLE_W'(phase_reg) &&
                                      TAG_W'(since_lock_reg / EVENT_PERIOD) == slot_reg)) &&
            (cycle_reg == '1 || int'(cycle_reg) >= (enabled_reg ? RESET_CYCLES + 2 : LANE_START) +
                                int'(since_lock_reg)) &&
            since_lock_reg != '0 :
            since_lock_reg == '0 && slot_reg == '0 && phase_reg == '0 && seen_reg == '0));
        inv_grid_raw : assert (
            u_dut.u_link_rx_contract.out_started_reg == grid_seen(since, FIRST_RAW, 0) &&
            (!grid_seen(since, FIRST_RAW, 0) ||
             (8'(u_dut.u_link_rx_contract.out_since_reg) == 8'(grid_age(phase_reg, FIRST_RAW, 0)) &&
              u_dut.u_link_rx_contract.out_tag_reg == grid_tag(phase_reg, slot_reg, FIRST_RAW, 0))));
        inv_grid_rec : assert (
            u_dut.u_stub_buf_contract.rec_started_reg == grid_seen(since, FIRST_REC, 0) &&
            (!grid_seen(since, FIRST_REC, 0) ||
             u_dut.u_stub_buf_contract.rec_tag_reg == grid_tag(phase_reg, slot_reg, FIRST_REC, 0)));
        inv_grid_cand : assert (
            u_dut.u_stub_collect_contract.last_seen_reg == grid_seen(since, FIRST_CAND, 0) &&
            u_dut.u_stub_collect_contract.early_seen_reg == grid_seen(since, FIRST_CAND, 1) &&
            (!grid_seen(since, FIRST_CAND, 0) ||
             (9'(u_dut.u_stub_collect_contract.last_age_reg) == grid_age(phase_reg, FIRST_CAND, 0) &&
              u_dut.u_stub_collect_contract.last_tag_reg ==
              grid_tag(phase_reg, slot_reg, FIRST_CAND, 0) &&
              u_dut.u_stub_collect_contract.last_count_reg <= NCAND_W'(N_CAND))) &&
            (!grid_seen(since, FIRST_CAND, 1) ||
             (9'(u_dut.u_stub_collect_contract.early_age_reg) == grid_age(phase_reg, FIRST_CAND, 1) &&
              u_dut.u_stub_collect_contract.early_tag_reg ==
              grid_tag(phase_reg, slot_reg, FIRST_CAND, 1) &&
              u_dut.u_stub_collect_contract.early_count_reg <= NCAND_W'(N_CAND))));
        inv_grid_cev : assert (
            u_dut.u_rz_filter_contract.last_seen_reg == grid_seen(since, FIRST_CEV, 0) &&
            (!grid_seen(since, FIRST_CEV, 0) ||
             (9'(u_dut.u_rz_filter_contract.last_age_reg) == grid_age(phase_reg, FIRST_CEV, 0) &&
              u_dut.u_rz_filter_contract.last_tag_reg == grid_tag(phase_reg, slot_reg, FIRST_CEV, 0) &&
              u_dut.u_rz_filter_contract.last_count ==
              (u_dut.u_stub_collect_contract.last_age_reg == 8'(EVENT_PERIOD) ?
               u_dut.u_stub_collect_contract.last_count_reg :
               u_dut.u_stub_collect_contract.early_count_reg))));
        inv_grid_jev : assert (
            u_dut.u_kf_contract.last_seen_reg == grid_seen(since, FIRST_JEV, 0) &&
            u_dut.u_kf_contract.early_seen_reg == grid_seen(since, FIRST_JEV, 1) &&
            (!grid_seen(since, FIRST_JEV, 0) ||
             (9'(u_dut.u_kf_contract.last_age_reg) == grid_age(phase_reg, FIRST_JEV, 0) &&
              u_dut.u_kf_contract.last_tag_reg == grid_tag(phase_reg, slot_reg, FIRST_JEV, 0) &&
              u_dut.u_kf_contract.last_jobs_reg <= 7'(N_FIT) &&
              u_dut.u_kf_contract.last_jobs_reg <= 7'(N_COMB) *
              7'(u_dut.u_kf_contract.last_age_reg - 1'b1))) &&
            (!grid_seen(since, FIRST_JEV, 1) ||
             (9'(u_dut.u_kf_contract.early_age_reg) == grid_age(phase_reg, FIRST_JEV, 1) &&
              u_dut.u_kf_contract.early_tag_reg == grid_tag(phase_reg, slot_reg, FIRST_JEV, 1) &&
              u_dut.u_kf_contract.early_jobs_reg <= 7'(N_FIT))));
      end
    end

    for (genvar age = 1; age <= BUF_HIST; age++) begin : g_grid_hist
      always_comb begin
        if (dp_rst_n) begin
          if (age <= RAW_HIST) begin
            inv_grid_raw_hist : assert (u_dut.u_link_rx_contract.start_hist_reg[age] ==
                (since >= CYCLE_W'(FIRST_RAW - 1 + age) &&
                 phase_reg == PHASE_W'((FIRST_RAW - 1 + age) % EVENT_PERIOD)));
          end
          inv_grid_fs_hist : assert (u_dut.u_stub_buf_contract.start_hist_reg[age] ==
              (since >= CYCLE_W'(FIRST_FS - 1 + age) &&
               phase_reg == PHASE_W'((FIRST_FS - 1 + age) % EVENT_PERIOD)));
        end
      end
    end

    for (genvar entry = 0; entry < SEL_DEPTH; entry++) begin : g_grid_kev
      always_comb begin
        if (dp_rst_n) begin
          inv_grid_kev : assert (
              u_dut.u_track_sel_contract.seen_reg[entry] == grid_seen(since, FIRST_KEV, entry) &&
              (!grid_seen(since, FIRST_KEV, entry) ||
               (9'(u_dut.u_track_sel_contract.age_reg[entry]) ==
                grid_age(phase_reg, FIRST_KEV, entry) &&
                u_dut.u_track_sel_contract.tag_reg[entry] ==
                grid_tag(phase_reg, slot_reg, FIRST_KEV, entry) &&
                u_dut.u_track_sel_contract.nfit_reg[entry] <= NFIT_W'(N_FIT))));
        end
      end
    end

    always_comb begin
      if (dp_rst_n) begin
        inv_grid_vev : assert (
            u_dut.u_z0_hist_contract.seen_reg[0] == grid_seen(since, FIRST_VEV, 0) &&
            (!grid_seen(since, FIRST_VEV, 0) ||
             (9'(u_dut.u_z0_hist_contract.age_reg[0]) == grid_age(phase_reg, FIRST_VEV, 0) &&
              u_dut.u_z0_hist_contract.tag_reg[0] == grid_tag(phase_reg, slot_reg, FIRST_VEV, 0) &&
              u_dut.u_z0_hist_contract.n_tracks_reg[0] <= NCAND_W'(N_TRACK))));
      end
    end

    for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_grid_rec
      always_comb begin
        if (dp_rst_n) begin
          inv_grid_rec : assert (
              u_dut.u_out_contract.seen_reg[entry] == grid_seen(since, FIRST_REC, entry) &&
              (!grid_seen(since, FIRST_REC, entry) ||
               (u_dut.u_out_contract.age_reg[entry] == grid_age(phase_reg, FIRST_REC, entry) &&
                u_dut.u_out_contract.tag_reg[entry] ==
                grid_tag(phase_reg, slot_reg, FIRST_REC, entry))));
          // the tracked event's record and IDs
          inv_tracked_rec : assert (!(track_reg && age_reg != '1 &&
              u_dut.u_out_contract.seen_reg[entry] &&
              age_reg == u_dut.u_out_contract.age_reg[entry] + due_reg -
              AGE_W'(RECORD_TO_HEADER)) ||
              (u_dut.u_out_contract.tag_reg[entry] == tag_reg &&
               u_dut.u_out_contract.event_id_reg[entry] == event_id_reg &&
               u_dut.u_out_contract.bunch_id_reg[entry] == bunch_id_reg));
        end
      end
    end

    // TRACKED EVENT INVARIANTS
    // The tracked slot's centre lies at_centre cycles back.
    logic signed [AGE_W+1:0] at_centre;
    logic [AGE_W-1:0] at_close;

    assign at_centre = $signed({2'b00, age_reg}) + (AGE_W + 2)'(HEADER_DELAY) -
        $signed({2'b00, due_reg});
    assign at_close = due_reg - AGE_W'(HEADER_DELAY - (FIRST_RAW - 1) - L_FMT - T_CLOSE + 1);

    always_comb begin
      if (dp_rst_n) begin
        inv_tracked_due : assert (!track_reg || (tracked_reg && age_reg != '0 &&
            due_reg <= AGE_W'(HEADER_DELAY + SKEW_MAX) && due_reg >= AGE_W'(HEADER_DELAY - SKEW_MAX) &&
            (!(ready_reg && age_reg > due_reg) || tracks_reg <= NTRACKS_W'(N_TRACK))));
        inv_tracked_grid : assert (!(track_reg && age_reg != '1) || (locked_reg &&
            since_lock_reg >= CYCLE_W'(age_reg) &&
            (at_centre >= 0 ?
             int'(phase_reg) == int'(at_centre) % EVENT_PERIOD &&
             tag_reg == slot_reg - TAG_W'(int'(at_centre) / EVENT_PERIOD) :
             int'(phase_reg) == int'(at_centre) + EVENT_PERIOD && tag_reg == slot_reg + 1'b1)));
        inv_tracked_seen : assert (!(track_reg && age_reg != '1 && at_centre < WIN_OPEN) ||
                                   seen_reg[0]);
        inv_tracked_lane0 : assert (!(track_reg && age_reg <= at_close) ||
            u_dut.u_link_rx_contract.lane0_id_reg[tag_reg[0]] == {bunch_id_reg, event_id_reg});
        inv_tracked_close : assert (!(track_reg && age_reg > at_close &&
            age_reg <= at_close + AGE_W'(EVENT_PERIOD)) ||
            (u_dut.u_stub_buf_contract.close_event_reg == event_id_reg &&
             u_dut.u_stub_buf_contract.close_bunch_reg == bunch_id_reg));
      end
    end
  end

  // RESET INVARIANTS
  // The prove depth of the locked form covers the reset synchronizers. With
  // a free timer the proof runs at depth 1, so they are tied to the inputs.
  if (FREE_TIMER) begin : g_reset_inv
    logic [1:0] rst_hist_reg;
    logic [1:0] presetn_hist_reg;

    always_ff @(posedge clk) begin
      rst_hist_reg <= {rst_hist_reg[0], rst_n};
      presetn_hist_reg <= {presetn_hist_reg[0], presetn};
    end

    logic presetn_held;  // presetn stayed high through the last reset
    logic cut_reg = 1'b1;  // both inputs low since the datapath last ran

    always_ff @(posedge clk) begin
      if (!presetn) cut_reg <= 1'b1;
      else if (dp_rst_n) cut_reg <= 1'b0;
    end

    assign presetn_held = powered_reg && !regs_reset_reg;

    always_comb begin
      inv_sync_hist : assert (
          (cycle_reg == '0 || (rst_hist_reg[0] == (cycle_reg >= CYCLE_W'(RESET_CYCLES + 1)) &&
                               presetn_hist_reg[0] ==
                               (cycle_reg >= CYCLE_W'(RESET_CYCLES + 1) || presetn_held))) &&
          (cycle_reg <= CYCLE_W'(1) ||
           (rst_hist_reg[1] == (cycle_reg >= CYCLE_W'(RESET_CYCLES + 2)) &&
            presetn_hist_reg[1] == (cycle_reg >= CYCLE_W'(RESET_CYCLES + 2) || presetn_held))));
      inv_sync_stages : assert (
          u_dut.u_dp_reset_sync.stage_reg ==
          {rst_n && rst_hist_reg == 2'b11, rst_n && rst_hist_reg[0]} &&
          u_dut.u_reg_reset_sync.stage_reg ==
          {presetn && presetn_hist_reg == 2'b11, presetn && presetn_hist_reg[0]});
      inv_frame_cut : assert ((presetn_hist_reg == 2'b11 || cut_reg) &&
          (!cut_reg || (!powered_reg && cycle_reg == '0) ||
           (!frame_open_reg && !u_dut.u_out_contract.frame_open_reg)));
    end
  end

  // RELEASE HISTORY
  // With a free timer the events keep no period, so the history of every
  // contract follows the ages of the last events released by the slot timer
  // of the mtf_link_rx contract instead of the grid. Age 1 is the cycle after
  // the window end. Entry 0 is the newest event, and entry k carries the
  // newest tag less k. An event reaches the contract of <marker> at age
  // FIRST_<marker> - FIRST_RELEASE + 1, and the entries that have not
  // reached it yet are counted in front of its own.
  localparam integer RAW_DELAY = SLOT_START + L_IN - L_FMT - 1 - WIN_CLOSE;  // release to raw start
  localparam integer FIRST_RELEASE = FIRST_RAW - RAW_DELAY;
  localparam integer GHOST_DEPTH =
      (FIRST_REC - FIRST_RELEASE + EVENT_PERIOD - 1) / EVENT_PERIOD + OUT_DEPTH;
  localparam integer GHOST_W = 10;
  localparam integer PENDING_W = 4;

  function automatic logic [PENDING_W-1:0] ghost_pending(
      input logic [GHOST_DEPTH-1:0] seen, input logic [GHOST_DEPTH*GHOST_W-1:0] ages,
      input integer first);
    ghost_pending = '0;
    for (int k = 0; k < GHOST_DEPTH; k++) begin
      if (seen[k] && int'(ages[k*GHOST_W+:GHOST_W]) <= first - FIRST_RELEASE) begin
        ghost_pending = ghost_pending + 1'b1;
      end
    end
  endfunction

  function automatic logic ghost_hit(input logic [GHOST_DEPTH-1:0] seen,
                                     input logic [GHOST_DEPTH*GHOST_W-1:0] ages,
                                     input integer age);
    ghost_hit = 1'b0;
    for (int k = 0; k < GHOST_DEPTH; k++) begin
      if (seen[k] && ages[k*GHOST_W+:GHOST_W] == GHOST_W'(age)) ghost_hit = 1'b1;
    end
  endfunction

  if (FREE_TIMER) begin : g_ghost
    logic [GHOST_DEPTH-1:0] releases_reg;
    logic [GHOST_DEPTH*GHOST_W-1:0] ages_reg;
    logic [TAG_W-1:0] newest_tag;

    assign newest_tag = u_dut.u_link_rx_contract.u_timer.tag_reg - 1'b1;

    always_ff @(posedge clk) begin
      if (!dp_rst_n) begin
        releases_reg <= '0;
        ages_reg <= '0;
      end else begin
        for (int k = 0; k < GHOST_DEPTH; k++) begin
          if (u_dut.u_link_rx_contract.u_timer.window_end && u_dut.u_link_rx_contract.u_timer.hit) begin
            if (k == 0) begin
              releases_reg[k] <= 1'b1;
              ages_reg[k*GHOST_W+:GHOST_W] <= GHOST_W'(1);
            end else begin
              releases_reg[k] <= releases_reg[k-1];
              ages_reg[k*GHOST_W+:GHOST_W] <= ages_reg[(k-1)*GHOST_W+:GHOST_W] == '1 ?
                  '1 : ages_reg[(k-1)*GHOST_W+:GHOST_W] + 1'b1;
            end
          end else if (ages_reg[k*GHOST_W+:GHOST_W] != '1) begin
            ages_reg[k*GHOST_W+:GHOST_W] <= ages_reg[k*GHOST_W+:GHOST_W] + 1'b1;
          end
        end
      end
    end

    // Entry of the contract of <marker> in the history
    function automatic logic [PENDING_W:0] entry_index(input integer first, input integer entry);
      return {1'b0, ghost_pending(releases_reg, ages_reg, first)} + (PENDING_W + 1)'(entry);
    endfunction

    function automatic logic entry_seen(input integer first, input integer entry);
      logic [PENDING_W:0] at;
      at = entry_index(first, entry);
      return at < (PENDING_W + 1)'(GHOST_DEPTH) && releases_reg[at];
    endfunction

    function automatic logic [GHOST_W-1:0] entry_age(input integer first, input integer entry,
                                               input integer limit);
      logic [GHOST_W-1:0] raw;
      raw = ages_reg[entry_index(first, entry)*GHOST_W+:GHOST_W] - GHOST_W'(first - FIRST_RELEASE);
      return raw > GHOST_W'(limit) ? GHOST_W'(limit) : raw;
    endfunction

    function automatic logic [TAG_W-1:0] entry_tag(input integer first, input integer entry);
      return newest_tag - TAG_W'(entry_index(first, entry));
    endfunction

    // HEADERS OF THE RELEASED EVENTS
    // With tready high since reset, a header leaves only in cycle S + D_OUT of
    // an event that the slot timer released, and every released event has
    // its header then, with the count of events released before it as tag.
    // The timer takes a port header one cycle later, so its window end is
    // WIN_CLOSE + 1 cycles after the slot centre of the port.
    localparam integer RELEASE_TO_HEADER = HEADER_DELAY - WIN_CLOSE - 1;

    logic header_due;
    logic [TAG_W-1:0] header_due_tag;

    always_comb begin
      header_due = 1'b0;
      header_due_tag = '0;
      for (int k = 0; k < GHOST_DEPTH; k++) begin
        if (releases_reg[k] && ages_reg[k*GHOST_W+:GHOST_W] == GHOST_W'(RELEASE_TO_HEADER)) begin
          header_due = 1'b1;
          header_due_tag = newest_tag - TAG_W'(k);
        end
      end
    end

    header_on_release :
    assert property (@(posedge clk) disable iff (!dp_rst_n)
        !(ready_reg && header_out) || header_due);
    release_header_on_time :
    assert property (@(posedge clk) disable iff (!dp_rst_n)
        !(ready_reg && header_due) || (header_out && header_tag == header_due_tag));

    for (genvar k = 0; k < GHOST_DEPTH; k++) begin : g_entry
      always_comb begin
        if (dp_rst_n) begin
          inv_ghost_age : assert (!releases_reg[k] || ages_reg[k*GHOST_W+:GHOST_W] != '0);
          if (k > 0) begin
            inv_ghost_apart : assert (!releases_reg[k] || (releases_reg[k-1] &&
                (ages_reg[k*GHOST_W+:GHOST_W] == '1 ||
                 {1'b0, ages_reg[k*GHOST_W+:GHOST_W]} >=
                 {1'b0, ages_reg[(k-1)*GHOST_W+:GHOST_W]} + (GHOST_W + 1)'(EVENT_PERIOD))));
          end
          if (k < GHOST_DEPTH - 1) begin
            inv_ghost_first : assert (!(releases_reg[k] && !releases_reg[k+1]) ||
                                      newest_tag == TAG_W'(k));
          end
        end
      end
    end

    always_comb begin
      if (dp_rst_n) begin
        // The timer's release that the ghost follows, and its phase, which
        // keeps the next release EVENT_PERIOD cycles away while locked
        inv_ghost_timer : assert (
            u_dut.u_link_rx_contract.u_timer.released_reg == releases_reg[0] &&
            (releases_reg[0] || u_dut.u_link_rx_contract.u_timer.tag_reg == '0) &&
            (!releases_reg[0] || GHOST_W'(u_dut.u_link_rx_contract.u_timer.since_release_reg) ==
             (ages_reg[GHOST_W-1:0] > GHOST_W'(255) ? GHOST_W'(255) : ages_reg[GHOST_W-1:0])) &&
            (!(releases_reg[0] && u_dut.u_link_rx_contract.u_timer.locked_reg &&
               ages_reg[GHOST_W-1:0] < GHOST_W'(EVENT_PERIOD + 2)) ||
             int'(u_dut.u_link_rx_contract.u_timer.phase_reg) ==
             (WIN_CLOSE + int'(ages_reg[GHOST_W-1:0])) % EVENT_PERIOD));
        inv_ghost_raw : assert (
            u_dut.u_link_rx_contract.out_started_reg == entry_seen(FIRST_RAW, 0) &&
            (!entry_seen(FIRST_RAW, 0) ||
             (8'(u_dut.u_link_rx_contract.out_since_reg) == 8'(entry_age(FIRST_RAW, 0, 255)) &&
              u_dut.u_link_rx_contract.out_tag_reg == entry_tag(FIRST_RAW, 0))));
        inv_ghost_rec : assert (
            u_dut.u_stub_buf_contract.rec_started_reg == entry_seen(FIRST_REC, 0) &&
            (!entry_seen(FIRST_REC, 0) || u_dut.u_stub_buf_contract.rec_tag_reg == entry_tag(FIRST_REC, 0)));
        inv_ghost_cand : assert (
            u_dut.u_stub_collect_contract.last_seen_reg == entry_seen(FIRST_CAND, 0) &&
            u_dut.u_stub_collect_contract.early_seen_reg == entry_seen(FIRST_CAND, 1) &&
            (!entry_seen(FIRST_CAND, 0) ||
             (GHOST_W'(u_dut.u_stub_collect_contract.last_age_reg) == entry_age(FIRST_CAND, 0, 255) &&
              u_dut.u_stub_collect_contract.last_tag_reg == entry_tag(FIRST_CAND, 0) &&
              u_dut.u_stub_collect_contract.last_count_reg <= NCAND_W'(N_CAND))) &&
            (!entry_seen(FIRST_CAND, 1) ||
             (GHOST_W'(u_dut.u_stub_collect_contract.early_age_reg) == entry_age(FIRST_CAND, 1, 255) &&
              u_dut.u_stub_collect_contract.early_tag_reg == entry_tag(FIRST_CAND, 1) &&
              u_dut.u_stub_collect_contract.early_count_reg <= NCAND_W'(N_CAND))));
        // The marker of rz_filter is the last candidate set or the one before
        inv_ghost_cev : assert (
            u_dut.u_rz_filter_contract.last_seen_reg == entry_seen(FIRST_CEV, 0) &&
            (!entry_seen(FIRST_CEV, 0) ||
             (GHOST_W'(u_dut.u_rz_filter_contract.last_age_reg) == entry_age(FIRST_CEV, 0, 255) &&
              u_dut.u_rz_filter_contract.last_tag_reg == entry_tag(FIRST_CEV, 0) &&
              u_dut.u_rz_filter_contract.last_count ==
              (entry_index(FIRST_CEV, 0) == entry_index(FIRST_CAND, 0) ?
               u_dut.u_stub_collect_contract.last_count_reg :
               u_dut.u_stub_collect_contract.early_count_reg))));
        // No job arrives after age N_CAND, so the job count is checked with
        // the age only below it, where the product cannot overflow.
        inv_ghost_jev : assert (
            u_dut.u_kf_contract.last_seen_reg == entry_seen(FIRST_JEV, 0) &&
            u_dut.u_kf_contract.early_seen_reg == entry_seen(FIRST_JEV, 1) &&
            (!entry_seen(FIRST_JEV, 0) ||
             (GHOST_W'(u_dut.u_kf_contract.last_age_reg) == entry_age(FIRST_JEV, 0, 255) &&
              u_dut.u_kf_contract.last_tag_reg == entry_tag(FIRST_JEV, 0) &&
              u_dut.u_kf_contract.last_jobs_reg <= 7'(N_FIT) &&
              (u_dut.u_kf_contract.last_age_reg > 8'(N_CAND) ||
               u_dut.u_kf_contract.last_jobs_reg <= 7'(N_COMB) *
               7'(u_dut.u_kf_contract.last_age_reg - 1'b1)))) &&
            (!entry_seen(FIRST_JEV, 1) ||
             (GHOST_W'(u_dut.u_kf_contract.early_age_reg) == entry_age(FIRST_JEV, 1, 255) &&
              u_dut.u_kf_contract.early_tag_reg == entry_tag(FIRST_JEV, 1) &&
              u_dut.u_kf_contract.early_jobs_reg <= 7'(N_FIT))));
        inv_ghost_vev : assert (
            u_dut.u_z0_hist_contract.seen_reg[0] == entry_seen(FIRST_VEV, 0) &&
            (!entry_seen(FIRST_VEV, 0) ||
             (GHOST_W'(u_dut.u_z0_hist_contract.age_reg[0]) == entry_age(FIRST_VEV, 0, 255) &&
              u_dut.u_z0_hist_contract.tag_reg[0] == entry_tag(FIRST_VEV, 0) &&
              u_dut.u_z0_hist_contract.n_tracks_reg[0] <= NCAND_W'(N_TRACK))));
      end
    end

    for (genvar age_at = 1; age_at <= BUF_HIST; age_at++) begin : g_hist
      always_comb begin
        if (dp_rst_n) begin
          if (age_at <= RAW_HIST) begin
            inv_ghost_raw_hist : assert (u_dut.u_link_rx_contract.start_hist_reg[age_at] ==
                ghost_hit(releases_reg, ages_reg, RAW_DELAY + age_at));
          end
          inv_ghost_fs_hist : assert (u_dut.u_stub_buf_contract.start_hist_reg[age_at] ==
              ghost_hit(releases_reg, ages_reg, FIRST_FS - FIRST_RELEASE + age_at));
        end
      end
    end

    for (genvar entry = 0; entry < SEL_DEPTH; entry++) begin : g_kev
      always_comb begin
        if (dp_rst_n) begin
          inv_ghost_kev : assert (
              u_dut.u_track_sel_contract.seen_reg[entry] == entry_seen(FIRST_KEV, entry) &&
              (!entry_seen(FIRST_KEV, entry) ||
               (GHOST_W'(u_dut.u_track_sel_contract.age_reg[entry]) ==
                entry_age(FIRST_KEV, entry, 255) &&
                u_dut.u_track_sel_contract.tag_reg[entry] == entry_tag(FIRST_KEV, entry) &&
                u_dut.u_track_sel_contract.nfit_reg[entry] <= NFIT_W'(N_FIT))));
        end
      end
    end

    for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_rec
      always_comb begin
        if (dp_rst_n) begin
          inv_ghost_rec : assert (
              u_dut.u_out_contract.seen_reg[entry] == entry_seen(FIRST_REC, entry) &&
              (!entry_seen(FIRST_REC, entry) ||
               (GHOST_W'(u_dut.u_out_contract.age_reg[entry]) == entry_age(FIRST_REC, entry, 511) &&
                u_dut.u_out_contract.tag_reg[entry] == entry_tag(FIRST_REC, entry))));
        end
      end
    end
  end

  // OUTPUT FRAME INVARIANTS
  // The frame seen here against the frame tracker of the mtf_out contract.
  // Both open flags keep their value through a datapath reset.
  always_comb begin
    inv_power : assert (powered_reg || cycle_reg <= CYCLE_W'(RESET_CYCLES + 1));
    inv_sync : assert (dp_rst_n == (cycle_reg >= CYCLE_W'(RESET_CYCLES + 2)));
    if (powered_reg || rst_n) begin
      inv_frame_open : assert (frame_open_reg == u_dut.u_out_contract.frame_open_reg);
    end
  end

  always_comb begin
    if (dp_rst_n) begin
      inv_frame : assert (frame_open_reg == u_dut.u_out_contract.frame_open_reg &&
          first_header_reg == u_dut.u_out_contract.first_header_reg &&
          after_reset_reg == u_dut.u_out_contract.after_reset_reg &&
          ready_reg == u_dut.u_out_contract.ready_reg &&
          (!ready_reg || since_header_reg == u_dut.u_out_contract.since_due_reg) &&
          (first_header_reg || (frame_tag_reg == u_dut.u_out_contract.frame_tag_reg &&
                                NCAND_W'(frame_tracks_reg) ==
                                u_dut.u_out_contract.frame_tracks_reg &&
                                NCAND_W'(beats_reg) == u_dut.u_out_contract.beats_reg)) &&
          (!frame_open_reg || after_reset_reg || !first_header_reg));
    end
  end

  if (!FREE_TIMER) begin : g_tracked_frame
    always_comb begin
      if (dp_rst_n) begin
        inv_tracked_frame : assert (!(track_reg && ready_reg && age_reg > due_reg &&
            age_reg <= due_reg + trailer_after) ||
            (frame_open_reg && frame_tag_reg == tag_reg && frame_tracks_reg == tracks_reg &&
             u_dut.u_out_contract.frame_tracks_reg == NCAND_W'(tracks_reg) &&
             AGE_W'(beats_reg) == (age_reg - due_reg - 1'b1 < AGE_W'(tracks_reg) ?
                                   age_reg - due_reg - 1'b1 : AGE_W'(tracks_reg)) &&
             AGE_W'(since_header_reg) == (age_reg - due_reg < AGE_W'(VTX_AFTER) ?
                                          age_reg - due_reg : AGE_W'(VTX_AFTER))));
      end
    end
  end

endmodule

// UNIT CONTRACTS
// Every unit on the event path is a black box whose outputs are free. Its
// contract assumes its output guarantees and asserts its input assumptions,
// which its neighbours' guarantees must imply.
bind mtf_top mtf_link_rx_contract #(
    .UNIT_PROOF(0)
) u_link_rx_contract (
    .clk           (clk),
    .rst_n         (dp_rst_n),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .cfg_en        (cfg_en),
    .cfg_relock    (cfg_relock),
    .m_raw_valid   (raw_valid),
    .m_raw_start   (raw_start),
    .m_raw_tag     (raw_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id)
);

bind mtf_top mtf_stub_fmt_contract #(
    .UNIT_PROOF(0)
) u_stub_fmt_contract (
    .clk        (clk),
    .rst_n      (dp_rst_n),
    .s_raw_valid(raw_valid),
    .s_raw_start(raw_start),
    .s_raw_tag  (raw_tag),
    .m_fs_valid (fs_valid),
    .m_fs_start (fs_start),
    .m_fs_tag   (fs_tag)
);

bind mtf_top mtf_stub_buf_contract #(
    .UNIT_PROOF(0)
) u_stub_buf_contract (
    .clk           (clk),
    .rst_n         (dp_rst_n),
    .s_fs_valid    (fs_valid),
    .s_fs_start    (fs_start),
    .s_fs_tag      (fs_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id),
    .m_good_valid  (good_valid),
    .m_good_tag    (good_tag),
    .m_rec_valid   (rec_valid),
    .m_rec_tag     (rec_tag),
    .m_rec_event_id(rec_event_id),
    .m_rec_bunch_id(rec_bunch_id),
    .m_rp_valid    (rp_valid),
    .m_rp_slot     (rp_slot),
    .m_rp_start    (rp_start),
    .m_rp_tag      (rp_tag)
);

bind mtf_top mtf_ht_contract #(
    .UNIT_PROOF(0)
) u_ht_contract (
    .clk         (clk),
    .rst_n       (dp_rst_n),
    .s_fs_valid  (fs_valid),
    .s_fs_start  (fs_start),
    .s_fs_tag    (fs_tag),
    .s_good_valid(good_valid),
    .s_good_tag  (good_tag),
    .m_cand_valid(cand_valid),
    .m_cand_tag  (cand_tag),
    .m_cand_count(cand_count),
    .m_cand_ovf  (cand_ovf)
);

bind mtf_top mtf_stub_collect_contract #(
    .UNIT_PROOF(0)
) u_stub_collect_contract (
    .clk         (clk),
    .rst_n       (dp_rst_n),
    .s_cand_valid(cand_valid),
    .s_cand_tag  (cand_tag),
    .s_cand_count(cand_count),
    .s_cand_ovf  (cand_ovf),
    .s_rp_start  (rp_start),
    .s_rp_tag    (rp_tag),
    .m_cl_valid  (cl_valid),
    .m_cl_tag    (cl_tag),
    .m_cl_rank   (cl_rank),
    .m_cev_valid (cev_valid),
    .m_cev_tag   (cev_tag),
    .m_cev_flags (cev_flags)
);

bind mtf_top mtf_rz_filter_contract #(
    .UNIT_PROOF(0)
) u_rz_filter_contract (
    .clk        (clk),
    .rst_n      (dp_rst_n),
    .s_cl_valid (cl_valid),
    .s_cl_tag   (cl_tag),
    .s_cl_rank  (cl_rank),
    .s_cev_valid(cev_valid),
    .s_cev_tag  (cev_tag),
    .s_cev_flags(cev_flags),
    .m_job_valid(job_valid),
    .m_job_data (job_data),
    .m_job_tag  (job_tag),
    .m_jev_valid(jev_valid),
    .m_jev_tag  (jev_tag),
    .m_jev_flags(jev_flags)
);

bind mtf_top mtf_kf_contract #(
    .UNIT_PROOF(0)
) u_kf_contract (
    .clk        (clk),
    .rst_n      (dp_rst_n),
    .s_job_valid(job_valid),
    .s_job_tag  (job_tag),
    .s_jev_valid(jev_valid),
    .s_jev_tag  (jev_tag),
    .s_jev_flags(jev_flags),
    .m_kev_valid(kev_valid),
    .m_kev_tag  (kev_tag),
    .m_kev_flags(kev_flags),
    .m_kev_nfit (kev_nfit)
);

bind mtf_top mtf_track_sel_contract #(
    .UNIT_PROOF(0)
) u_track_sel_contract (
    .clk              (clk),
    .rst_n            (dp_rst_n),
    .s_kev_valid      (kev_valid),
    .s_kev_tag        (kev_tag),
    .s_kev_flags      (kev_flags),
    .s_kev_nfit       (kev_nfit),
    .m_sel_valid      (sel_valid),
    .m_sel_tag        (sel_tag),
    .m_sel_n_tracks   (sel_n_tracks),
    .m_sel_flags      (sel_flags),
    .m_vtx_ev         (vtx_ev),
    .m_vtx_ev_tag     (vtx_ev_tag),
    .m_vtx_ev_n_tracks(vtx_ev_n_tracks)
);

bind mtf_top mtf_z0_hist_contract #(
    .UNIT_PROOF(0)
) u_z0_hist_contract (
    .clk              (clk),
    .rst_n            (dp_rst_n),
    .s_vtx_ev         (vtx_ev),
    .s_vtx_ev_tag     (vtx_ev_tag),
    .s_vtx_ev_n_tracks(vtx_ev_n_tracks),
    .m_vtx_valid      (vtx_valid),
    .m_vtx_tag        (vtx_tag),
    .m_vtx_found      (vtx_found),
    .m_vtx_z0         (vtx_z0),
    .m_vtx_mask       (vtx_mask)
);

bind mtf_top mtf_out_contract #(
    .UNIT_PROOF(0)
) u_out_contract (
    .clk           (clk),
    .rst_n         (dp_rst_n),
    .frame_rst_n   (frame_rst_n),
    .s_rec_valid   (rec_valid),
    .s_rec_tag     (rec_tag),
    .s_rec_event_id(rec_event_id),
    .s_rec_bunch_id(rec_bunch_id),
    .s_sel_valid   (sel_valid),
    .s_sel_tag     (sel_tag),
    .s_sel_n_tracks(sel_n_tracks),
    .s_vtx_valid   (vtx_valid),
    .s_vtx_tag     (vtx_tag),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready)
);
