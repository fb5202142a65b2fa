// Formal check of the mtf_link_rx close IDs and lane flags against the vote of the window headers.

module link_rx_vote_prop #(
    parameter integer HEADER_LANES = 12,  // lanes that may send a header
    parameter integer STEADY = 0  // CTRL.EN set, no relock and no reset after the first cycle
) (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    cfg_en,
    cfg_relock,
    close_valid,
    close_status,
    close_event_id,
    close_bunch_id
);

  `include "mtf_defs.vh"

  localparam integer PHASE_W = 6;
  localparam integer SINCE_W = 8;
  localparam integer MISS_W = 3;
  localparam integer MISS_UNLOCK = 4;  // empty windows in a row
  localparam integer WIN_CLOSE = SKEW_MAX;
  localparam integer WIN_OPEN = EVENT_PERIOD - SKEW_MAX;
  localparam integer LOCK_WAIT = EVENT_PERIOD + 2;  // release to the first header that can lock
  localparam integer CLOSE_WAIT = L_IN + T_CLOSE - 1;  // window end, which is S here, to close
  localparam integer ID_W = EVENT_ID_W + BUNCH_ID_W;
  localparam integer VOTE_W = $clog2(N_LANE + 1);
  localparam integer REC_W = 2;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE*LANE_DATA_W-1:0] s_axis_tdata;
  input logic [N_LANE-1:0] s_axis_tvalid;
  input logic [N_LANE-1:0] s_axis_tready;
  input logic cfg_en;
  input logic cfg_relock;
  input logic close_valid;
  input logic [N_LANE*LSTAT_W-1:0] close_status;
  input logic [EVENT_ID_W-1:0] close_event_id;
  input logic [BUNCH_ID_W-1:0] close_bunch_id;

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // HEADERS
  // A port header is taken one cycle later, with CTRL of that cycle, as in
  // link_rx_relock. Its IDs are {bunch, event}, bits [35:0] of the beat.
  logic [N_LANE-1:0] header_port;
  logic [N_LANE-1:0] header_reg;
  logic [  ID_W-1:0] header_id_reg[N_LANE];

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_header
    assign header_port[lane] = s_axis_tvalid[lane] && s_axis_tready[lane] &&
        s_axis_tdata[lane*LANE_DATA_W+BEAT_TYPE_LSB+:2] == BEAT_HEADER;

    always_ff @(posedge clk) begin
      header_id_reg[lane] <= s_axis_tdata[lane*LANE_DATA_W+HDR_EVENT_LSB+:ID_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) header_reg <= '0;
    else header_reg <= header_port;
  end

  // INPUT LIMITS
  // Lanes from HEADER_LANES up send no header, so they are missing in every
  // window. Their other beats stay free.
  if (HEADER_LANES < N_LANE) begin : g_header_lanes
    always_comb begin
      header_lanes : assume (header_port[N_LANE-1:HEADER_LANES] == '0);
    end
  end

  if (STEADY) begin : g_steady
    always_comb begin
      if (!init_reg) begin
        steady_reset : assume (rst_n);
        steady_control : assume (cfg_en && !cfg_relock);
      end
    end
  end

  // SLOT TIMER
  // Phase 0 is the lock cycle and the centre of every later window. A lane
  // joins with its first header of a window, and a further one is late.
  logic locked_reg;
  logic [PHASE_W-1:0] phase_reg;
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
  logic release_now;

  assign request = cfg_relock || !cfg_en;
  assign in_window = locked_reg &&
      (phase_reg >= PHASE_W'(WIN_OPEN) || phase_reg <= PHASE_W'(WIN_CLOSE));
  assign window_end = locked_reg && phase_reg == PHASE_W'(WIN_CLOSE);
  assign lock_ready = (!locked_reg || (cfg_relock && !in_window)) && cfg_en &&
      (!released_reg || since_release_reg >= SINCE_W'(LOCK_WAIT));
  assign joined = !cfg_en ? '0 : lock_ready ? header_reg : in_window ? header_reg & ~seen_reg : '0;
  assign hit = hit_reg || joined != '0;
  assign release_now = window_end && hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      phase_reg <= '0;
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

  // HEADERS OF THE OPEN WINDOW
  logic [N_LANE-1:0] has_reg;
  logic [ID_W-1:0] id_reg[N_LANE];
  logic [N_LANE-1:0] has;
  logic [ID_W-1:0] id[N_LANE];

  always_comb begin
    has = has_reg | joined;
    for (int lane = 0; lane < N_LANE; lane++) begin
      id[lane] = joined[lane] ? header_id_reg[lane] : id_reg[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || window_end) has_reg <= '0;
    else has_reg <= has;
    for (int lane = 0; lane < N_LANE; lane++) id_reg[lane] <= id[lane];
  end

  // VOTE
  // Lanes are scanned upwards and only a larger group replaces the leader,
  // so a tie goes to the group that holds the lowest lane.
  logic [VOTE_W-1:0] votes[N_LANE];
  logic [VOTE_W-1:0] best;
  logic [ID_W-1:0] ref_id;
  logic [N_LANE-1:0] differs;
  logic tie;

  always_comb begin
    best = '0;
    ref_id = '0;
    tie = 1'b0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      votes[lane] = '0;
      for (int other = 0; other < N_LANE; other++) begin
        if (has[lane] && has[other] && id[other] == id[lane]) votes[lane] = votes[lane] + 1'b1;
      end
    end
    for (int lane = 0; lane < N_LANE; lane++) begin
      if (votes[lane] > best) begin
        best   = votes[lane];
        ref_id = id[lane];
      end
    end
    for (int lane = 0; lane < N_LANE; lane++) begin
      differs[lane] = has[lane] && id[lane] != ref_id;
      if (differs[lane] && votes[lane] == best) tie = 1'b1;
    end
  end

  // EXPECTED CLOSES
  // Releases are at least one period apart and a close comes CLOSE_WAIT
  // cycles after its release, so at most two records are pending.
  logic [CLOSE_WAIT:1] release_hist_reg;  // bit k: a release k cycles ago
  logic [REC_W-1:0] rec_write_reg;
  logic [REC_W-1:0] rec_read_reg;
  logic [ID_W-1:0] rec_id_reg[2**REC_W];
  logic [N_LANE-1:0] rec_has_reg[2**REC_W];
  logic [N_LANE-1:0] rec_differs_reg[2**REC_W];
  logic [2**REC_W-1:0] rec_tie_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_hist_reg <= '0;
      rec_write_reg <= '0;
      rec_read_reg <= '0;
    end else begin
      release_hist_reg <= {release_hist_reg[CLOSE_WAIT-1:1], release_now};
      if (release_now) rec_write_reg <= rec_write_reg + 1'b1;
      if (close_valid) rec_read_reg <= rec_read_reg + 1'b1;
    end
    if (release_now) begin
      rec_id_reg[rec_write_reg] <= ref_id;
      rec_has_reg[rec_write_reg] <= has;
      rec_differs_reg[rec_write_reg] <= differs;
      rec_tie_reg[rec_write_reg] <= tie;
    end
  end

  logic [ID_W-1:0] expect_id;
  logic [N_LANE-1:0] expect_has;
  logic [N_LANE-1:0] expect_differs;
  logic expect_tie;
  logic check;

  assign expect_id = rec_id_reg[rec_read_reg];
  assign expect_has = rec_has_reg[rec_read_reg];
  assign expect_differs = rec_differs_reg[rec_read_reg];
  assign expect_tie = rec_tie_reg[rec_read_reg];
  assign check = rst_n && !init_reg;

  // PROPERTIES
  always_comb begin
    if (init_reg) reset_first : assume (!rst_n);
    if (check) begin
      close_on_timer : assert (close_valid == release_hist_reg[CLOSE_WAIT]);
      if (close_valid) close_ids_vote : assert ({close_bunch_id, close_event_id} == expect_id);
    end
  end

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_flag
    wire [LSTAT_W-1:0] code = close_status[lane*LSTAT_W+:LSTAT_W];

    always_comb begin
      if (check && close_valid) begin
        lane_missing : assert ((code == LSTAT_MISSING) == !expect_has[lane]);
        lane_mismatch : assert ((code == LSTAT_MISMATCH) == expect_differs[lane]);
      end
    end
  end

  // COVER
  always_comb begin
    if (check && close_valid) begin
      c_lane0_outvoted : cover (expect_differs[0]);
      c_tie_to_lane0 : cover (expect_tie && expect_has[0] && !expect_differs[0]);
      c_tie_without_lane0 : cover (expect_tie && !expect_has[0]);
    end
  end

endmodule

// BIND
// Headers on lanes 0 to 5 only, because with all 12 lanes bmc left the
// first close undecided.
bind mtf_link_rx link_rx_vote_prop #(
    .HEADER_LANES(6),
    .STEADY      (1)
) u_vote_prop (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .cfg_en        (cfg_en),
    .cfg_relock    (cfg_relock),
    .close_valid   (close_valid),
    .close_status  (close_status),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id)
);
