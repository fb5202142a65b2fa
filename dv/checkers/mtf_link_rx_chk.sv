// Bound assertions for the lane receivers: slot timer, event markers, deskew FIFOs and tags.

module mtf_link_rx_chk (
    clk,
    rst_n,
    s_axis_tready,
    locked_reg,
    phase_reg,
    lock_ready,
    in_window,
    hdr_join,
    stat_release,
    pop_active_reg,
    pop_par_reg,
    m_raw_valid,
    m_raw_start,
    m_raw_tag,
    close_valid,
    close_tag,
    close_status
);

  `include "mtf_defs.vh"

  localparam integer PHASE_W = $clog2(EVENT_PERIOD);
  localparam integer START_DELAY = L_IN - L_FMT - 1;  // stat_release is at S + 1
  localparam integer CLOSE_DELAY = EVENT_PERIOD;
  localparam integer PTR_W = $clog2(DESKEW_DEPTH);
  localparam integer LEVEL_W = $clog2(DESKEW_DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_axis_tready;
  input logic locked_reg;
  input logic [PHASE_W-1:0] phase_reg;
  input logic lock_ready;
  input logic in_window;
  input logic [N_LANE-1:0] hdr_join;
  input logic stat_release;
  input logic pop_active_reg;
  input logic pop_par_reg;
  input logic [N_LANE-1:0] m_raw_valid;
  input logic m_raw_start;
  input logic [TAG_W-1:0] m_raw_tag;
  input logic close_valid;
  input logic [TAG_W-1:0] close_tag;
  input logic [N_LANE*LSTAT_W-1:0] close_status;

  // EVENT HISTORY
  logic [TAG_W-1:0] start_count;
  logic [TAG_W-1:0] close_count;
  logic released;
  int since_release;
  int since_start;
  int raw_count[N_LANE];
  logic [CLOSE_DELAY-1:0] release_hist;  // bit n: release n + 1 cycles ago

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_hist <= '0;
      start_count <= '0;
      close_count <= '0;
      released <= 1'b0;
      since_release <= 0;
      since_start <= EVENT_PERIOD;
      for (int lane = 0; lane < N_LANE; lane++) raw_count[lane] <= 0;
    end else begin
      release_hist <= {release_hist[CLOSE_DELAY-2:0], stat_release};
      if (m_raw_start) start_count <= start_count + 1'b1;
      if (close_valid) close_count <= close_count + 1'b1;
      if (stat_release) begin
        released <= 1'b1;
        since_release <= 1;
      end else if (since_release < 4 * EVENT_PERIOD) begin
        since_release <= since_release + 1;
      end
      if (m_raw_start) since_start <= 1;
      else if (since_start < EVENT_PERIOD) since_start <= since_start + 1;
      for (int lane = 0; lane < N_LANE; lane++) begin
        if (m_raw_start) raw_count[lane] <= int'(m_raw_valid[lane]);
        else raw_count[lane] <= raw_count[lane] + int'(m_raw_valid[lane]);
      end
    end
  end

  // PORT
  // Checked in reset too: tready must be low there.
  tready_follows_reset :
  assert property (@(posedge clk) s_axis_tready == {N_LANE{rst_n}})
  else $error("s_axis_tready %h with rst_n %b", s_axis_tready, rst_n);

  // SLOT TIMER
  join_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) (|hdr_join) |-> in_window || lock_ready)
  else $error("header joined outside a window");

  window_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) in_window |-> locked_reg)
  else $error("window open while unlocked");

  release_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_release |-> phase_reg == PHASE_W'(SKEW_MAX + 1))
  else $error("release at phase %0d", phase_reg);

  release_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_release |-> !released || since_release >= EVENT_PERIOD)
  else $error("release %0d cycles after the previous one", since_release);

  // EVENT MARKERS
  start_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) stat_release |-> ##START_DELAY m_raw_start)
  else $error("no raw start %0d cycles after a release", START_DELAY);

  start_only_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) m_raw_start |-> release_hist[START_DELAY-1])
  else $error("raw start without a release");

  close_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) stat_release |-> ##CLOSE_DELAY close_valid)
  else $error("no close one period after a release");

  close_only_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> release_hist[CLOSE_DELAY-1])
  else $error("close without a release");

  // TAG ORDER
  start_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_raw_start |-> m_raw_tag == start_count)
  else $error("raw start tag %0d, expected %0d", m_raw_tag, start_count);

  close_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> close_tag == close_count)
  else $error("close tag %0d, expected %0d", close_tag, close_count);

  // RAW STUBS
  // Stubs leave in the 36 cycles from the start marker, at most N_STUB per lane.
  raw_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|m_raw_valid) |-> m_raw_start || since_start < EVENT_PERIOD)
  else $error("raw stub outside a stub window");

  for (genvar lane = 0; lane < N_LANE; lane++) begin : gen_lane
    raw_per_event :
    assert property (@(posedge clk) disable iff (!rst_n) raw_count[lane] <= N_STUB)
    else $error("lane %0d sent %0d raw stubs in one event", lane, raw_count[lane]);

    status_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        close_valid |-> close_status[lane*LSTAT_W+:LSTAT_W] <= LSTAT_TRUNCATED)
    else $error("lane %0d status code %0d", lane, close_status[lane*LSTAT_W+:LSTAT_W]);

    // DESKEW FIFO
    // Entries of each window parity are counted so that the order invariant can be
    // checked: the popping event's entries sit at the head, and none is left when
    // its stub window ends.
    wire fifo_push = g_lane[lane].u_lane.fifo_push;
    wire fifo_pop = g_lane[lane].u_lane.fifo_pop;
    wire push_request = g_lane[lane].u_lane.push;
    wire fifo_full = g_lane[lane].u_lane.fifo_full;
    wire fifo_empty = g_lane[lane].u_lane.fifo_empty;
    wire push_par = g_lane[lane].u_lane.frame_par_reg;
    wire head_par = g_lane[lane].u_lane.head_par;
    wire close_eval = g_lane[lane].u_lane.close;
    wire [LEVEL_W-1:0] level = g_lane[lane].u_lane.level_reg;
    wire [1:0] frame_state = g_lane[lane].u_lane.frame_state_reg;
    int parity_count[2];
    logic last_pop;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        parity_count[0] <= 0;
        parity_count[1] <= 0;
        last_pop <= 1'b0;
      end else begin
        for (int par = 0; par < 2; par++) begin
          parity_count[par] <= parity_count[par] + int'(fifo_push && push_par == 1'(par)) -
              int'(fifo_pop && head_par == 1'(par));
        end
        last_pop <= close_eval;
      end
    end

    fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) push_request |-> !fifo_full)
    else $error("lane %0d deskew FIFO overflow", lane);

    fifo_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty)
    else $error("lane %0d deskew FIFO underflow", lane);

    fifo_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(level) == parity_count[0] + parity_count[1] && int'(level) <= DESKEW_DEPTH)
    else $error("lane %0d FIFO level %0d", lane, level);

    pop_own_event :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> head_par == pop_par_reg)
    else $error("lane %0d popped a stub of the next event", lane);

    fifo_head_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_active_reg && !fifo_empty && head_par != pop_par_reg |-> parity_count[pop_par_reg] == 0)
    else $error("lane %0d entries of the popping event behind the next event", lane);

    fifo_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        last_pop |-> parity_count[pop_par_reg] == int'(fifo_pop && head_par == pop_par_reg))
    else $error("lane %0d stubs left at the end of the stub window", lane);

    frame_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) frame_state != 2'd3)
    else $error("lane %0d frame state %0d", lane, frame_state);
  end

endmodule

bind mtf_link_rx mtf_link_rx_chk u_mtf_link_rx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tready (s_axis_tready),
    .locked_reg    (locked_reg),
    .phase_reg     (phase_reg),
    .lock_ready    (lock_ready),
    .in_window     (in_window),
    .hdr_join      (hdr_join),
    .stat_release  (stat_release),
    .pop_active_reg(pop_active_reg),
    .pop_par_reg   (pop_par_reg),
    .m_raw_valid   (m_raw_valid),
    .m_raw_start   (m_raw_start),
    .m_raw_tag     (m_raw_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_status  (close_status)
);

module mtf_link_rx_vote_chk (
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

  localparam integer ID_W = EVENT_ID_W + BUNCH_ID_W;
  localparam integer MISS_UNLOCK = 4;  // empty windows in a row
  localparam integer LOCK_WAIT = EVENT_PERIOD + 2;  // release to the first header that can lock
  localparam integer CLOSE_WAIT = L_IN + T_CLOSE - 1;  // window end, which is S here, to close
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

  // HEADERS
  // A port header is taken one cycle later, with CTRL of that cycle, as the
  // slot timer checks of mtf_link_rx_event_chk take it.
  logic [N_LANE-1:0] header_port;
  logic [N_LANE-1:0] header_reg;
  logic [  ID_W-1:0] header_id_reg[N_LANE];

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_header
    assign header_port[lane] = s_axis_tvalid[lane] && s_axis_tready[lane] &&
        s_axis_tdata[lane*LANE_DATA_W+BEAT_TYPE_LSB+:2] == BEAT_HEADER;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) header_reg <= '0;
    else header_reg <= header_port;
    for (int lane = 0; lane < N_LANE; lane++) begin
      header_id_reg[lane] <= s_axis_tdata[lane*LANE_DATA_W+HDR_EVENT_LSB+:ID_W];
    end
  end

  // SLOT TIMER
  // Phase 0 is the lock cycle and the centre of every later window. A lane
  // joins with its first header of a window, and a further one is late.
  logic locked;
  int phase;
  logic released;
  logic hit_reg;
  logic [N_LANE-1:0] seen;
  int miss;
  logic pending;
  int since_release;
  logic request;
  logic in_window;
  logic window_end;
  logic lock_ready;
  logic [N_LANE-1:0] joined;
  logic hit;
  logic release_now;

  assign request = cfg_relock || !cfg_en;
  assign in_window = locked && (phase >= EVENT_PERIOD - SKEW_MAX || phase <= SKEW_MAX);
  assign window_end = locked && phase == SKEW_MAX;
  assign lock_ready = (!locked || (cfg_relock && !in_window)) && cfg_en &&
      (!released || since_release >= LOCK_WAIT);
  assign joined = !cfg_en ? '0 : lock_ready ? header_reg : in_window ? header_reg & ~seen : '0;
  assign hit = hit_reg || joined != '0;
  assign release_now = window_end && hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
      phase <= 0;
      released <= 1'b0;
      hit_reg <= 1'b0;
      seen <= '0;
      miss <= 0;
      pending <= 1'b0;
      since_release <= 0;
    end else begin
      if (since_release < 255) since_release <= since_release + 1;

      if (lock_ready && joined != '0) begin
        locked <= 1'b1;
        phase <= 1;
        hit_reg <= 1'b1;
        seen <= joined;
        miss <= 0;
        pending <= 1'b0;
      end else if (locked) begin
        phase <= phase == EVENT_PERIOD - 1 ? 0 : phase + 1;
        if (window_end) begin
          hit_reg <= 1'b0;
          seen <= '0;
          pending <= 1'b0;
          miss <= hit ? 0 : miss + 1;
          if (pending || request || (!hit && miss == MISS_UNLOCK - 1)) locked <= 1'b0;
          if (hit) begin
            released <= 1'b1;
            since_release <= 1;
          end
        end else if (in_window) begin
          hit_reg <= hit;
          seen <= seen | joined;
          pending <= pending || request;
        end else if (request) begin
          locked <= 1'b0;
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
  int votes[N_LANE];
  int best;
  logic [ID_W-1:0] ref_id;
  logic [N_LANE-1:0] differs;
  logic tie;

  always_comb begin
    best = 0;
    ref_id = '0;
    tie = 1'b0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      votes[lane] = 0;
      for (int other = 0; other < N_LANE; other++) begin
        if (has[lane] && has[other] && id[other] == id[lane]) votes[lane] = votes[lane] + 1;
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
  logic [CLOSE_WAIT:1] release_hist;  // bit k: a release k cycles ago
  logic [REC_W-1:0] rec_write;
  logic [REC_W-1:0] rec_read;
  logic [ID_W-1:0] rec_id[2**REC_W];
  logic [N_LANE-1:0] rec_has[2**REC_W];
  logic [N_LANE-1:0] rec_differs[2**REC_W];
  logic [2**REC_W-1:0] rec_tie;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_hist <= '0;
      rec_write <= '0;
      rec_read <= '0;
    end else begin
      release_hist <= {release_hist[CLOSE_WAIT-1:1], release_now};
      if (release_now) rec_write <= rec_write + 1'b1;
      if (close_valid) rec_read <= rec_read + 1'b1;
    end
    if (release_now) begin
      rec_id[rec_write] <= ref_id;
      rec_has[rec_write] <= has;
      rec_differs[rec_write] <= differs;
      rec_tie[rec_write] <= tie;
    end
  end

  logic [ID_W-1:0] expect_id;
  logic [N_LANE-1:0] expect_has;
  logic [N_LANE-1:0] expect_differs;
  logic expect_tie;

  assign expect_id = rec_id[rec_read];
  assign expect_has = rec_has[rec_read];
  assign expect_differs = rec_differs[rec_read];
  assign expect_tie = rec_tie[rec_read];

  // CLOSE
  close_on_timer :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid == release_hist[CLOSE_WAIT])
  else $error("close valid %b, expected %b from the releases", close_valid, !close_valid);

  close_ids_vote :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> {close_bunch_id, close_event_id} == expect_id)
  else $error("close IDs %h, vote %h", {close_bunch_id, close_event_id}, expect_id);

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_flag
    wire [LSTAT_W-1:0] code = close_status[lane*LSTAT_W+:LSTAT_W];

    lane_missing :
    assert property (@(posedge clk) disable iff (!rst_n)
        close_valid |-> (code == LSTAT_MISSING) == !expect_has[lane])
    else $error("lane %0d status %0d, header in the window %b", lane, code, expect_has[lane]);

    lane_mismatch :
    assert property (@(posedge clk) disable iff (!rst_n)
        close_valid |-> (code == LSTAT_MISMATCH) == expect_differs[lane])
    else $error("lane %0d status %0d, header differs %b", lane, code, expect_differs[lane]);
  end

  // VOTE COVER
  c_lane0_outvoted :
  cover property (@(posedge clk) disable iff (!rst_n) close_valid && expect_differs[0]);
  c_tie_to_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_valid && expect_tie && expect_has[0] && !expect_differs[0]);

endmodule

bind mtf_link_rx mtf_link_rx_vote_chk u_mtf_link_rx_vote_chk (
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
