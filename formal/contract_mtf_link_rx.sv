// Event-marker contract of mtf_link_rx: starts and closes on the slot timer of the lane headers.

module mtf_link_rx_contract #(
    parameter integer UNIT_PROOF = 1
) (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    cfg_en,
    cfg_relock,
    m_raw_valid,
    m_raw_start,
    m_raw_tag,
    close_valid,
    close_tag,
    close_event_id,
    close_bunch_id
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;
  localparam integer PHASE_W = 6;
  localparam integer ID_W = EVENT_ID_W + BUNCH_ID_W;
  localparam integer CLOSE_DELAY = L_FMT + T_CLOSE - 1;  // raw start to close
  localparam integer WIN_CLOSE = SKEW_MAX;  // last window phase after the slot centre
  localparam integer WIN_OPEN = EVENT_PERIOD - SKEW_MAX;  // first window phase before it
  localparam integer START_PHASE = SLOT_START + L_IN - L_FMT;  // slot centre to the raw start

  input logic clk;
  input logic rst_n;
  input logic [N_LANE*LANE_DATA_W-1:0] s_axis_tdata;
  input logic [N_LANE-1:0] s_axis_tvalid;
  input logic [N_LANE-1:0] s_axis_tready;
  input logic cfg_en;
  input logic cfg_relock;
  input logic [N_LANE-1:0] m_raw_valid;
  input logic m_raw_start;
  input logic [TAG_W-1:0] m_raw_tag;
  input logic close_valid;
  input logic [TAG_W-1:0] close_tag;
  input logic [EVENT_ID_W-1:0] close_event_id;
  input logic [BUNCH_ID_W-1:0] close_bunch_id;

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // SLOT GRID
  // The first header after reset locks the grid, with phase 0 at the slot
  // centre. The grid guarantees hold while the lanes keep to it: CTRL.EN set
  // and no relock from the first header on, every header inside a window and
  // at most one per lane and window, and a lane 0 header in every window.
  logic [N_LANE-1:0] header_in;
  logic locked_reg;
  logic [PHASE_W-1:0] phase_reg;
  logic [TAG_W-1:0] slot_reg;  // slot of the centre last passed
  logic [N_LANE-1:0] seen_reg;  // lanes with a header in the open window
  logic grid_ok_reg;
  logic [ID_W-1:0] lane0_id_reg[2];  // lane 0 IDs by slot parity
  logic [PHASE_W-1:0] phase;
  logic in_window;
  logic early;
  logic window_close;
  logic grid_ok;

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_header_in
    assign header_in[lane] = s_axis_tvalid[lane] && s_axis_tready[lane] &&
        s_axis_tdata[lane*LANE_DATA_W+BEAT_TYPE_LSB+:2] == BEAT_HEADER;
  end

  assign phase = locked_reg ? phase_reg : '0;
  assign in_window = !locked_reg || phase <= PHASE_W'(WIN_CLOSE) || phase >= PHASE_W'(WIN_OPEN);
  assign early = locked_reg && phase >= PHASE_W'(WIN_OPEN);
  assign window_close = locked_reg && phase_reg == PHASE_W'(WIN_CLOSE);

  always_comb begin
    grid_ok = grid_ok_reg;
    if ((header_in != '0 || locked_reg) && (!cfg_en || cfg_relock)) grid_ok = 1'b0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      if (header_in[lane] && (!in_window || seen_reg[lane])) grid_ok = 1'b0;
    end
    if (window_close && !(seen_reg[0] || header_in[0])) grid_ok = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      phase_reg <= '0;
      slot_reg <= '0;
      seen_reg <= '0;
      grid_ok_reg <= 1'b1;
    end else begin
      grid_ok_reg <= grid_ok;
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
    if (header_in[0]) begin
      lane0_id_reg[early ? !slot_reg[0] : slot_reg[0]] <=
          s_axis_tdata[HDR_EVENT_LSB+:ID_W];
    end
  end

  // SLOT TIMER
  // The raw starts and their tags against the slot timer of the lane
  // headers and CTRL, unlock and relock included, for any lane input.
  link_rx_relock_prop #(
      .UNIT_PROOF(UNIT_PROOF)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .cfg_en       (cfg_en),
      .cfg_relock   (cfg_relock),
      .m_raw_start  (m_raw_start),
      .m_raw_tag    (m_raw_tag)
  );

  // OUTPUT MARKERS
  logic out_started_reg;
  logic [AGE_W-1:0] out_since_reg;
  logic [TAG_W-1:0] out_tag_reg;
  logic [CLOSE_DELAY:1] start_hist_reg;  // bit k: a start k cycles ago
  logic [AGE_W-1:0] out_offset;

  assign out_offset = m_raw_start ? '0 : out_since_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_started_reg <= 1'b0;
      out_since_reg <= '0;
      out_tag_reg <= '0;
      start_hist_reg <= '0;
    end else begin
      start_hist_reg <= {start_hist_reg[CLOSE_DELAY-1:1], m_raw_start};
      if (m_raw_start) begin
        out_started_reg <= 1'b1;
        out_since_reg <= AGE_W'(1);
        out_tag_reg <= m_raw_tag;
      end else if (out_since_reg != '1) begin
        out_since_reg <= out_since_reg + 1'b1;
      end
    end
  end

  logic in_reset_first;
  logic out_spacing;
  logic out_tag_order;
  logic out_tag_held;
  logic out_valid_window;
  logic out_close_time;
  logic out_close_tag;
  logic grid_start;
  logic grid_tag;
  logic grid_close_ids;

  assign in_reset_first = !init_reg || !rst_n;
  assign out_spacing = !(m_raw_start && out_started_reg && out_since_reg < AGE_W'(EVENT_PERIOD));
  assign out_tag_order = !m_raw_start ||
      m_raw_tag == (out_started_reg ? out_tag_reg + 1'b1 : TAG_W'(0));
  assign out_tag_held = m_raw_start || !out_started_reg || m_raw_tag == out_tag_reg;
  assign out_valid_window = m_raw_valid == '0 ||
      ((m_raw_start || out_started_reg) && out_offset <= AGE_W'(T_STUB_CLOSE));
  assign out_close_time = close_valid == start_hist_reg[CLOSE_DELAY];
  assign out_close_tag = !close_valid || close_tag == out_tag_reg;
  assign grid_start = !grid_ok_reg ||
      m_raw_start == (locked_reg && phase_reg == PHASE_W'(START_PHASE));
  assign grid_tag = !(grid_ok_reg && m_raw_start) || m_raw_tag == slot_reg;
  assign grid_close_ids = !(grid_ok_reg && close_valid) ||
      {close_bunch_id, close_event_id} == lane0_id_reg[!slot_reg[0]];

  // PROPERTIES
  if (UNIT_PROOF) begin : g_unit
    always_comb begin
      reset_first : assume (in_reset_first);
      if (rst_n) begin
        raw_spacing : assert (out_spacing);
        raw_tag_order : assert (out_tag_order);
        raw_tag_held : assert (out_tag_held);
        raw_valid_window : assert (out_valid_window);
        close_time : assert (out_close_time);
        close_tag_match : assert (out_close_tag);
        raw_start_on_grid : assert (grid_start);
        raw_tag_is_slot : assert (grid_tag);
        close_ids_lane0 : assert (grid_close_ids);
      end
    end
  end else begin : g_top
    always_comb begin
      reset_first : assert (in_reset_first);
      if (rst_n) begin
        raw_spacing : assume (out_spacing);
        raw_tag_order : assume (out_tag_order);
        raw_tag_held : assume (out_tag_held);
        raw_valid_window : assume (out_valid_window);
        close_time : assume (out_close_time);
        close_tag_match : assume (out_close_tag);
        raw_start_on_grid : assume (grid_start);
        raw_tag_is_slot : assume (grid_tag);
        close_ids_lane0 : assume (grid_close_ids);
      end
    end
  end

endmodule
