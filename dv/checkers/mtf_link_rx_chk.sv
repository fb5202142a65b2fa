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
