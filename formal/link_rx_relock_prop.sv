// Formal check of the mtf_link_rx event starts against the slot timer rules, unlock and relock included.

module link_rx_relock_prop (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    cfg_en,
    cfg_relock,
    m_raw_start,
    m_raw_tag
);

  `include "mtf_defs.vh"

  localparam integer PHASE_W = 6;
  localparam integer SINCE_W = 8;
  localparam integer MISS_W = 3;
  localparam integer MISS_UNLOCK = 4;  // empty windows in a row
  localparam integer WIN_CLOSE = SKEW_MAX;
  localparam integer WIN_OPEN = EVENT_PERIOD - SKEW_MAX;
  localparam integer RAW_DELAY = SLOT_START + L_IN - L_FMT - 1 - WIN_CLOSE;  // release to raw start
  localparam integer LOCK_WAIT = EVENT_PERIOD + 2;  // release to the first header that can lock

  input logic clk;
  input logic rst_n;
  input logic [N_LANE*LANE_DATA_W-1:0] s_axis_tdata;
  input logic [N_LANE-1:0] s_axis_tvalid;
  input logic [N_LANE-1:0] s_axis_tready;
  input logic cfg_en;
  input logic cfg_relock;
  input logic m_raw_start;
  input logic [TAG_W-1:0] m_raw_tag;

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // HEADERS
  // A port header is taken here one cycle later, with CTRL of that cycle, as
  // the lane input register takes it. Beats are ignored while CTRL.EN is 0.
  logic [N_LANE-1:0] header_port;
  logic [N_LANE-1:0] header_reg;

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_header
    assign header_port[lane] = s_axis_tvalid[lane] && s_axis_tready[lane] &&
        s_axis_tdata[lane*LANE_DATA_W+BEAT_TYPE_LSB+:2] == BEAT_HEADER;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) header_reg <= '0;
    else header_reg <= header_port;
  end

  // SLOT TIMER
  // Phase 0 is the lock cycle and the centre of every later window. A second
  // header of a lane in one window is late. The timer unlocks on a request
  // outside a window, at the window end after a request inside it, and after
  // four empty windows. A header locks it again only from S + 37 of the last
  // released event on.
  logic locked_reg;
  logic [PHASE_W-1:0] phase_reg;
  logic [TAG_W-1:0] tag_reg;  // tag of the next event
  logic released_reg;
  logic hit_reg;
  logic [N_LANE-1:0] seen_reg;
  logic [MISS_W-1:0] miss_reg;
  logic pending_reg;
  logic [SINCE_W-1:0] since_release_reg;

  logic request;
  logic in_window;
  logic window_end;
  logic lock_ready;
  logic [N_LANE-1:0] joined;
  logic hit;

  assign request = cfg_relock || !cfg_en;
  assign in_window = locked_reg &&
      (phase_reg >= PHASE_W'(WIN_OPEN) || phase_reg <= PHASE_W'(WIN_CLOSE));
  assign window_end = locked_reg && phase_reg == PHASE_W'(WIN_CLOSE);
  assign lock_ready = !locked_reg && cfg_en &&
      (!released_reg || since_release_reg >= SINCE_W'(LOCK_WAIT));
  assign joined = !cfg_en ? '0 : lock_ready ? header_reg : in_window ? header_reg & ~seen_reg : '0;
  assign hit = hit_reg || joined != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      phase_reg <= '0;
      tag_reg <= '0;
      released_reg <= 1'b0;
      hit_reg <= 1'b0;
      seen_reg <= '0;
      miss_reg <= '0;
      pending_reg <= 1'b0;
      since_release_reg <= '0;
    end else begin
      if (since_release_reg != '1) since_release_reg <= since_release_reg + 1'b1;

      if (lock_ready && joined != '0) begin
        locked_reg <= 1'b1;
        phase_reg <= PHASE_W'(1);
        hit_reg <= 1'b1;
        seen_reg <= joined;
        miss_reg <= '0;
        pending_reg <= 1'b0;
      end else if (locked_reg) begin
        phase_reg <= phase_reg == PHASE_W'(EVENT_PERIOD - 1) ? '0 : phase_reg + 1'b1;
        if (window_end) begin
          hit_reg <= 1'b0;
          seen_reg <= '0;
          pending_reg <= 1'b0;
          miss_reg <= hit ? '0 : miss_reg + 1'b1;
          if (pending_reg || request || (!hit && miss_reg == MISS_W'(MISS_UNLOCK - 1))) begin
            locked_reg <= 1'b0;
          end
          if (hit) begin
            tag_reg <= tag_reg + 1'b1;
            released_reg <= 1'b1;
            since_release_reg <= SINCE_W'(1);
          end
        end else if (in_window) begin
          hit_reg <= hit;
          seen_reg <= seen_reg | joined;
          pending_reg <= pending_reg || request;
        end else if (request) begin
          locked_reg <= 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (init_reg) reset_first : assume (!rst_n);
    if (rst_n && !init_reg) begin
      raw_start_on_timer : assert (m_raw_start ==
          (released_reg && since_release_reg == SINCE_W'(RAW_DELAY)));
      raw_tag_on_timer : assert (!m_raw_start || m_raw_tag == tag_reg - 1'b1);
    end
  end

endmodule
