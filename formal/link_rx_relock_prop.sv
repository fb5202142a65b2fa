// Formal check of the mtf_link_rx event starts against the slot timer rules, unlock and relock included.

module link_rx_relock_prop #(
    parameter bit UNIT_PROOF = 1'b1  // 0: the properties are assumed, as in a contract
) (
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
  // released event on. A header taken with a request outside a window finds
  // the timer unlocked.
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
  assign lock_ready = (!locked_reg || (cfg_relock && !in_window)) && cfg_en &&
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
  logic start_on_timer;
  logic tag_on_timer;

  assign start_on_timer = m_raw_start == (released_reg && since_release_reg == SINCE_W'(RAW_DELAY));
  assign tag_on_timer = !m_raw_start || m_raw_tag == tag_reg - 1'b1;

  if (UNIT_PROOF) begin : g_unit
    always_comb begin
      if (init_reg) reset_first : assume (!rst_n);
      if (rst_n && !init_reg) begin
        raw_start_on_timer : assert (start_on_timer);
        raw_tag_on_timer : assert (tag_on_timer);
      end
    end
  end else begin : g_top
    always_comb begin
      if (init_reg) reset_first : assert (!rst_n);
      if (rst_n && !init_reg) begin
        raw_start_on_timer : assume (start_on_timer);
        raw_tag_on_timer : assume (tag_on_timer);
      end
    end
  end

endmodule

// INDUCTION INVARIANTS
// The unit's timer, header flags and start pipeline as functions of the
// wrapper's slot timer, for the k-induction tasks.

module link_rx_relock_inv (
    clk,
    init,
    header,
    model_locked,
    model_phase,
    model_tag,
    model_released,
    model_hit,
    model_seen,
    model_miss,
    model_pending,
    model_since,
    locked,
    phase,
    slot_par,
    miss,
    win_hit,
    unlock_pending,
    release_event,
    release_count,
    pop_active,
    pop_par,
    pop_tag,
    start_pipe,
    raw_tag,
    in_valid,
    in_data,
    flag_hdr
);

  `include "mtf_defs.vh"

  localparam integer PHASE_W = 6;
  localparam integer SINCE_W = 8;
  localparam integer MISS_W = 3;
  localparam integer MISS_UNLOCK = 4;
  localparam integer WIN_CLOSE = SKEW_MAX;
  localparam integer WIN_OPEN = EVENT_PERIOD - SKEW_MAX;
  localparam integer RAW_DELAY = SLOT_START + L_IN - L_FMT - 1 - WIN_CLOSE;
  localparam integer FLIGHT_LAST = EVENT_PERIOD + 1;  // pop ends after the next pop switch
  localparam integer CLOSE_SINCE = EVENT_PERIOD;
  localparam integer PAR_SINCE = EVENT_PERIOD - WIN_CLOSE;  // slot parity toggled from here on

  input logic clk;
  input logic init;
  input logic [N_LANE-1:0] header;
  input logic model_locked;
  input logic [PHASE_W-1:0] model_phase;
  input logic [TAG_W-1:0] model_tag;
  input logic model_released;
  input logic model_hit;
  input logic [N_LANE-1:0] model_seen;
  input logic [MISS_W-1:0] model_miss;
  input logic model_pending;
  input logic [SINCE_W-1:0] model_since;
  input logic locked;
  input logic [PHASE_W-1:0] phase;
  input logic slot_par;
  input logic [1:0] miss;
  input logic win_hit;
  input logic unlock_pending;
  input logic release_event;
  input logic [TAG_W-1:0] release_count;
  input logic pop_active;
  input logic pop_par;
  input logic [TAG_W-1:0] pop_tag;
  input logic start_pipe;
  input logic [TAG_W-1:0] raw_tag;
  input logic [N_LANE-1:0] in_valid;
  input logic [N_LANE-1:0][LANE_DATA_W-1:0] in_data;
  input logic [N_LANE-1:0][1:0] flag_hdr;

  // MODEL VIEW
  // After a release the unit's phase runs on until its pop ends, whatever
  // the lock, so the phase follows the cycles since the release.
  logic [N_LANE-1:0] in_header;
  logic model_window;
  logic release_now;
  logic flight;
  logic popping;
  logic [PHASE_W:0] flight_sum;
  logic [PHASE_W-1:0] flight_phase;
  logic window_par;
  logic [1:0] closing;

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_in_header
    assign in_header[lane] = in_valid[lane] &&
        in_data[lane][BEAT_TYPE_LSB+:2] == BEAT_HEADER;
  end

  assign model_window = model_locked &&
      (model_phase >= PHASE_W'(WIN_OPEN) || model_phase <= PHASE_W'(WIN_CLOSE));
  assign release_now = model_released && model_since == SINCE_W'(1);
  assign flight = model_released && model_since <= SINCE_W'(FLIGHT_LAST);
  assign popping = flight && !release_now;
  assign flight_sum = (PHASE_W + 1)'(WIN_CLOSE) + (PHASE_W + 1)'(model_since);
  assign flight_phase = flight_sum >= (PHASE_W + 1)'(EVENT_PERIOD) ?
      PHASE_W'(flight_sum - (PHASE_W + 1)'(EVENT_PERIOD)) : PHASE_W'(flight_sum);
  assign window_par = phase >= PHASE_W'(WIN_OPEN) ? !slot_par : slot_par;

  for (genvar par = 0; par < 2; par++) begin : g_closing
    assign closing[par] = model_released && model_since <= SINCE_W'(CLOSE_SINCE) &&
        (release_now ? slot_par == 1'(par) : pop_par == 1'(par));
  end

  // TIMER
  always_comb begin
    if (!init) begin
      inv_header : assert (header == in_header);
      inv_locked : assert (locked == model_locked);
      inv_model_phase : assert (!model_locked || model_phase < PHASE_W'(EVENT_PERIOD));
      inv_phase : assert (!model_locked || phase == model_phase);
      inv_miss : assert (!model_locked ||
          (model_miss < MISS_W'(MISS_UNLOCK) && miss == model_miss[1:0]));
      inv_hit : assert (win_hit == model_hit && model_hit == (model_seen != '0));
      inv_pending : assert (unlock_pending == model_pending);
      inv_model_window : assert (model_window || (model_seen == '0 && !model_pending));
    end
  end

  // RELEASE AND START
  always_comb begin
    if (!init) begin
      inv_since : assert (!model_released || model_since != '0);
      inv_release : assert (release_event == release_now);
      inv_pop_active : assert (release_now || pop_active == flight);
      inv_flight_phase : assert (!flight || phase == flight_phase);
      inv_pop_par : assert (!popping ||
          pop_par == (model_since < SINCE_W'(PAR_SINCE) ? slot_par : !slot_par));
      inv_release_count : assert (release_count + TAG_W'(release_event) == model_tag);
      inv_pop_tag : assert (!popping || pop_tag == model_tag - 1'b1);
      inv_start_pipe : assert (start_pipe ==
          (model_released && model_since == SINCE_W'(RAW_DELAY - 1)));
      inv_raw_tag : assert (!(model_released && model_since >= SINCE_W'(RAW_DELAY)) ||
                            raw_tag == model_tag - 1'b1);
    end
  end

  // HEADER FLAGS
  // A flag is set only in its own open window and until the close of its
  // released event.
  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_flag
    for (genvar par = 0; par < 2; par++) begin : g_par
      always_comb begin
        if (!init) begin
          inv_flag_set : assert (!flag_hdr[lane][par] ||
              (model_window && window_par == 1'(par)) || closing[par]);
        end
      end
    end
    always_comb begin
      if (!init) begin
        inv_flag_window : assert (!model_window || flag_hdr[lane][window_par] == model_seen[lane]);
      end
    end
  end

endmodule
