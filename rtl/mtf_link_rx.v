// Input lanes, slot timer, reference vote and event release.

module mtf_link_rx (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tlast,
    s_axis_tready,
    cfg_en,
    cfg_relock,
    m_raw_valid,
    m_raw_stub,
    m_raw_start,
    m_raw_tag,
    close_valid,
    close_tag,
    close_status,
    close_event_id,
    close_bunch_id,
    stat_release,
    stat_late,
    slot_locked
);

  `include "mtf_defs.vh"

  localparam integer ID_W = EVENT_ID_W + BUNCH_ID_W;
  localparam integer PHASE_W = $clog2(EVENT_PERIOD);
  localparam integer VOTE_W = $clog2(N_LANE + 1);
  localparam integer MISS_W = 2;
  localparam [MISS_W-1:0] MISS_LAST = 2'd3;  // unlock after the fourth empty window

  // SLOT PHASES
  // The phase counts cycles of the input register stage, from 0 when the
  // locking header sits there. Port cycle S is phase SLOT_START.
  localparam integer PERIOD_LAST = EVENT_PERIOD - 1;
  localparam integer WIN_OPEN = EVENT_PERIOD - SKEW_MAX;
  localparam integer POP_FIRST = SLOT_START + 1;
  localparam integer DEADLINE = (SLOT_START + T_TRAILER_LAST) % EVENT_PERIOD;
  localparam integer CLOSE = DEADLINE + 1;  // port cycle S + 35, last stub of the event
  localparam [PHASE_W-1:0] PHASE_LAST = PERIOD_LAST[PHASE_W-1:0];
  localparam [PHASE_W-1:0] WIN_OPEN_PHASE = WIN_OPEN[PHASE_W-1:0];
  localparam [PHASE_W-1:0] WIN_CLOSE_PHASE = SKEW_MAX[PHASE_W-1:0];
  localparam [PHASE_W-1:0] POP_LAST_PHASE = SLOT_START[PHASE_W-1:0];
  localparam [PHASE_W-1:0] POP_FIRST_PHASE = POP_FIRST[PHASE_W-1:0];
  localparam [PHASE_W-1:0] DEADLINE_PHASE = DEADLINE[PHASE_W-1:0];
  localparam [PHASE_W-1:0] CLOSE_PHASE = CLOSE[PHASE_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [N_LANE*LANE_DATA_W-1:0] s_axis_tdata;
  input wire [N_LANE-1:0] s_axis_tvalid;
  input wire [N_LANE-1:0] s_axis_tlast;
  output wire [N_LANE-1:0] s_axis_tready;
  input wire cfg_en;
  input wire cfg_relock;
  output wire [N_LANE-1:0] m_raw_valid;
  output wire [N_LANE*RAW_STUB_W-1:0] m_raw_stub;
  output wire m_raw_start;
  output wire [TAG_W-1:0] m_raw_tag;
  output wire close_valid;
  output wire [TAG_W-1:0] close_tag;
  output wire [N_LANE*LSTAT_W-1:0] close_status;
  output wire [EVENT_ID_W-1:0] close_event_id;
  output wire [BUNCH_ID_W-1:0] close_bunch_id;
  output wire stat_release;
  output wire [N_LANE-1:0] stat_late;
  output wire slot_locked;

  // Lanes never stall, so tready follows the synchronized reset.
  assign s_axis_tready = {N_LANE{rst_n}};

  // TIMER STATE
  reg locked_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg slot_par_reg;
  reg [MISS_W-1:0] miss_reg;
  reg win_hit_reg;
  reg unlock_pending_reg;
  reg release_reg;
  reg [TAG_W-1:0] release_count_reg;
  reg pop_active_reg;
  reg pop_par_reg;
  reg [TAG_W-1:0] pop_tag_reg;

  wire [N_LANE-1:0] hdr_join;
  wire any_join = |hdr_join;

  // A new lock waits until the last released event has left its stub window,
  // so that slot starts stay at least one period apart. A RELOCK outside a
  // window frees the timer for the headers of its own cycle, which are taken
  // under the new CTRL value.
  wire in_flight = pop_active_reg | release_reg;
  wire in_window = locked_reg & ((phase_reg >= WIN_OPEN_PHASE) | (phase_reg <= WIN_CLOSE_PHASE));
  wire timer_free = ~locked_reg | (cfg_relock & ~in_window);
  wire lock_ready = timer_free & cfg_en & ~in_flight;
  wire join_open = in_window | lock_ready;
  wire join_par = (lock_ready | (phase_reg >= WIN_OPEN_PHASE)) ? ~slot_par_reg : slot_par_reg;
  wire lock_now = lock_ready & any_join;
  wire window_end = in_window & (phase_reg == WIN_CLOSE_PHASE);
  wire window_hit = win_hit_reg | any_join;
  wire unlock_request = cfg_relock | ~cfg_en;
  wire running = locked_reg | in_flight;
  wire period_end = running & (phase_reg == PHASE_LAST);
  wire pop_switch = running & (phase_reg == POP_LAST_PHASE);
  wire deadline = pop_active_reg & (phase_reg == DEADLINE_PHASE);
  wire close_eval = pop_active_reg & (phase_reg == CLOSE_PHASE);

  reg locked_next;
  reg [PHASE_W-1:0] phase_next;
  reg slot_par_next;
  reg [MISS_W-1:0] miss_next;
  reg unlock_pending_next;

  // An unlock request inside a window takes effect at the window end, after
  // its release, so that a window holding headers always releases its event.
  always @* begin
    locked_next = locked_reg;
    miss_next = miss_reg;
    unlock_pending_next = 1'b0;

    if (lock_now) begin
      locked_next = 1'b1;
      miss_next   = {MISS_W{1'b0}};
    end else if (locked_reg) begin
      if (window_end) begin
        miss_next = window_hit ? {MISS_W{1'b0}} : miss_reg + 1'b1;
        if (unlock_pending_reg || unlock_request || (!window_hit && miss_reg == MISS_LAST)) begin
          locked_next = 1'b0;
        end
      end else if (in_window) begin
        unlock_pending_next = unlock_pending_reg | unlock_request;
      end else if (unlock_request) begin
        locked_next = 1'b0;
      end
    end

    if (lock_now) begin
      phase_next = {{(PHASE_W - 1) {1'b0}}, 1'b1};
      slot_par_next = ~slot_par_reg;
    end else if (period_end) begin
      phase_next = {PHASE_W{1'b0}};
      slot_par_next = ~slot_par_reg;
    end else if (running) begin
      phase_next = phase_reg + 1'b1;
      slot_par_next = slot_par_reg;
    end else begin
      phase_next = phase_reg;
      slot_par_next = slot_par_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      phase_reg <= {PHASE_W{1'b0}};
      slot_par_reg <= 1'b0;
      miss_reg <= {MISS_W{1'b0}};
      win_hit_reg <= 1'b0;
      unlock_pending_reg <= 1'b0;
      release_reg <= 1'b0;
      release_count_reg <= {TAG_W{1'b0}};
      pop_active_reg <= 1'b0;
      pop_par_reg <= 1'b0;
      pop_tag_reg <= {TAG_W{1'b0}};
    end else begin
      locked_reg <= locked_next;
      phase_reg <= phase_next;
      slot_par_reg <= slot_par_next;
      miss_reg <= miss_next;
      win_hit_reg <= window_end ? 1'b0 : window_hit;
      unlock_pending_reg <= unlock_pending_next;
      release_reg <= window_end & window_hit;
      if (release_reg) begin
        release_count_reg <= release_count_reg + 1'b1;
      end
      if (pop_switch) begin
        pop_active_reg <= release_reg;
        pop_par_reg <= slot_par_reg;
        pop_tag_reg <= release_count_reg;
      end
    end
  end

  // REFERENCE VOTE
  // Stage 0 keeps the pairwise ID match of the open window, stage 1 counts
  // the headers behind each lane's pair, and stage 2 picks the pair with the
  // most headers, the lowest lane on a tie.
  wire [N_LANE*EVENT_ID_W-1:0] hdr_event_id;
  wire [N_LANE*BUNCH_ID_W-1:0] hdr_bunch_id;
  wire win_first = lock_ready | (locked_reg & (phase_reg == WIN_OPEN_PHASE));

  reg [N_LANE-1:0] joined_reg;
  reg [N_LANE-1:0] joined_next;
  reg [ID_W-1:0] id_reg[0:N_LANE-1];
  reg [ID_W-1:0] id_next[0:N_LANE-1];
  reg [N_LANE*N_LANE-1:0] match_reg;
  reg [N_LANE*N_LANE-1:0] match_next;
  reg vote_stage_reg;
  reg [VOTE_W-1:0] votes_reg[0:N_LANE-1];
  reg [VOTE_W-1:0] votes_next[0:N_LANE-1];
  reg [N_LANE-1:0] winner;
  reg [N_LANE-1:0] send_reg;
  reg [N_LANE-1:0] send_next;
  reg [ID_W-1:0] ref_id_reg;
  reg [ID_W-1:0] ref_id_next;

  always @* begin : p_match
    integer lane_a;
    integer lane_b;

    for (lane_a = 0; lane_a < N_LANE; lane_a = lane_a + 1) begin
      joined_next[lane_a] = (joined_reg[lane_a] & ~win_first) | hdr_join[lane_a];
      id_next[lane_a] = hdr_join[lane_a] ?
          {hdr_bunch_id[lane_a*BUNCH_ID_W+:BUNCH_ID_W], hdr_event_id[lane_a*EVENT_ID_W+:EVENT_ID_W]} :
          id_reg[lane_a];
    end
    for (lane_a = 0; lane_a < N_LANE; lane_a = lane_a + 1) begin
      for (lane_b = 0; lane_b < N_LANE; lane_b = lane_b + 1) begin
        match_next[lane_a*N_LANE+lane_b] = joined_next[lane_a] & joined_next[lane_b] &
            (id_next[lane_a] == id_next[lane_b]);
      end
    end
  end

  always @* begin : p_votes
    integer lane_a;
    integer lane_b;

    for (lane_a = 0; lane_a < N_LANE; lane_a = lane_a + 1) begin
      votes_next[lane_a] = {VOTE_W{1'b0}};
      for (lane_b = 0; lane_b < N_LANE; lane_b = lane_b + 1) begin
        votes_next[lane_a] = votes_next[lane_a] + {{(VOTE_W - 1) {1'b0}}, match_reg[lane_a*N_LANE+lane_b]};
      end
    end
  end

  always @* begin : p_winner
    integer lane_a;
    integer lane_b;

    for (lane_a = 0; lane_a < N_LANE; lane_a = lane_a + 1) begin
      winner[lane_a] = joined_reg[lane_a];
      for (lane_b = 0; lane_b < N_LANE; lane_b = lane_b + 1) begin
        if (lane_b < lane_a && votes_reg[lane_b] >= votes_reg[lane_a]) begin
          winner[lane_a] = 1'b0;
        end
        if (lane_b > lane_a && votes_reg[lane_b] > votes_reg[lane_a]) begin
          winner[lane_a] = 1'b0;
        end
      end
    end
    send_next   = {N_LANE{1'b0}};
    ref_id_next = {ID_W{1'b0}};
    for (lane_a = 0; lane_a < N_LANE; lane_a = lane_a + 1) begin
      send_next   = send_next | ({N_LANE{winner[lane_a]}} & match_reg[lane_a*N_LANE+:N_LANE]);
      ref_id_next = ref_id_next | ({ID_W{winner[lane_a]}} & id_reg[lane_a]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      joined_reg <= {N_LANE{1'b0}};
      match_reg <= {(N_LANE * N_LANE) {1'b0}};
      vote_stage_reg <= 1'b0;
      send_reg <= {N_LANE{1'b0}};
    end else begin
      joined_reg <= joined_next;
      match_reg <= match_next;
      vote_stage_reg <= release_reg;
      if (vote_stage_reg) begin
        send_reg <= send_next;
      end
    end
  end

  always @(posedge clk) begin : p_vote_regs
    integer lane_a;

    for (lane_a = 0; lane_a < N_LANE; lane_a = lane_a + 1) begin
      id_reg[lane_a] <= id_next[lane_a];
      if (release_reg) begin
        votes_reg[lane_a] <= votes_next[lane_a];
      end
    end
    if (vote_stage_reg) begin
      ref_id_reg <= ref_id_next;
    end
  end

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin : g_lane
      mtf_link_lane #(
          .LANE(lane)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_tdata     (s_axis_tdata[lane*LANE_DATA_W+:LANE_DATA_W]),
          .s_tvalid    (s_axis_tvalid[lane]),
          .s_tlast     (s_axis_tlast[lane]),
          .cfg_en      (cfg_en),
          .join_open   (join_open),
          .join_par    (join_par),
          .pop_active  (pop_active_reg),
          .pop_par     (pop_par_reg),
          .deadline    (deadline),
          .close       (close_eval),
          .send        (send_reg[lane]),
          .hdr_join    (hdr_join[lane]),
          .hdr_event_id(hdr_event_id[lane*EVENT_ID_W+:EVENT_ID_W]),
          .hdr_bunch_id(hdr_bunch_id[lane*BUNCH_ID_W+:BUNCH_ID_W]),
          .late        (stat_late[lane]),
          .m_raw_valid (m_raw_valid[lane]),
          .m_raw_stub  (m_raw_stub[lane*RAW_STUB_W+:RAW_STUB_W]),
          .status      (close_status[lane*LSTAT_W+:LSTAT_W])
      );
    end
  endgenerate

  // EVENT START
  // The first pop of an event reaches the raw outputs two cycles later.
  reg start_pipe_reg;
  reg raw_start_reg;
  reg [TAG_W-1:0] raw_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_pipe_reg <= 1'b0;
      raw_start_reg <= 1'b0;
      raw_tag_reg <= {TAG_W{1'b0}};
    end else begin
      start_pipe_reg <= pop_active_reg & (phase_reg == POP_FIRST_PHASE);
      raw_start_reg  <= start_pipe_reg;
      if (start_pipe_reg) begin
        raw_tag_reg <= pop_tag_reg;
      end
    end
  end

  // EVENT CLOSE
  reg close_valid_reg;
  reg [TAG_W-1:0] close_tag_reg;
  reg [ID_W-1:0] close_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_valid_reg <= 1'b0;
    end else begin
      close_valid_reg <= close_eval;
    end
    if (close_eval) begin
      close_tag_reg <= pop_tag_reg;
      close_id_reg  <= ref_id_reg;
    end
  end

  // OUTPUTS
  assign m_raw_start = raw_start_reg;
  assign m_raw_tag = raw_tag_reg;
  assign close_valid = close_valid_reg;
  assign close_tag = close_tag_reg;
  assign close_event_id = close_id_reg[EVENT_ID_W-1:0];
  assign close_bunch_id = close_id_reg[ID_W-1:EVENT_ID_W];
  assign stat_release = release_reg;
  assign slot_locked = locked_reg;

endmodule
