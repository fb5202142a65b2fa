// Bound assertions of the event-marker contracts of link_rx, stub_fmt, stub_buf and ht.

module mtf_link_rx_event_chk (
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

  localparam integer ID_W = EVENT_ID_W + BUNCH_ID_W;
  localparam integer CLOSE_DELAY = L_FMT + T_CLOSE - 1;
  localparam integer START_PHASE = SLOT_START + L_IN - L_FMT;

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

  // SLOT GRID
  // The grid checks apply while the lanes keep to the grid of the first
  // header: CTRL.EN set and no relock, every header inside a window, at most
  // one per lane and window, and a lane 0 header in every window.
  logic [N_LANE-1:0] header_in;
  logic locked;
  int phase;
  logic [TAG_W-1:0] slot;
  logic [N_LANE-1:0] seen;
  logic grid_ok;
  logic grid_ok_now;
  logic [ID_W-1:0] lane0_id[2];
  logic [ID_W-1:0] window_id[2];  // first header IDs of each window
  logic [1:0] window_any;
  logic [1:0] window_agree;  // every header of the window carries the same IDs
  logic header_slot;  // slot parity of this cycle's headers
  logic [ID_W-1:0] first_id_next;
  logic any_next;
  logic agree_next;
  logic in_window;
  logic early;

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_header_in
    assign header_in[lane] = s_axis_tvalid[lane] && s_axis_tready[lane] &&
        s_axis_tdata[lane*LANE_DATA_W+BEAT_TYPE_LSB+:2] == BEAT_HEADER;
  end

  assign in_window = !locked || phase <= SKEW_MAX || phase >= EVENT_PERIOD - SKEW_MAX;
  assign early = locked && phase >= EVENT_PERIOD - SKEW_MAX;

  always_comb begin
    grid_ok_now = grid_ok;
    if ((header_in != '0 || locked) && (!cfg_en || cfg_relock)) grid_ok_now = 1'b0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      if (header_in[lane] && (!in_window || seen[lane])) grid_ok_now = 1'b0;
    end
    if (locked && phase == SKEW_MAX && !(seen[0] || header_in[0])) grid_ok_now = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
      phase <= 0;
      slot <= '0;
      seen <= '0;
      grid_ok <= 1'b1;
    end else begin
      grid_ok <= grid_ok_now;
      if (header_in != '0 && !locked) begin
        locked <= 1'b1;
        phase  <= 1;
      end else if (locked) begin
        phase <= phase == EVENT_PERIOD - 1 ? 0 : phase + 1;
        if (phase == EVENT_PERIOD - 1) slot <= slot + 1'b1;
      end
      if (locked && phase == EVENT_PERIOD - SKEW_MAX - 1) seen <= '0;
      else seen <= seen | header_in;
    end
    if (header_in[0]) lane0_id[early ? !slot[0] : slot[0]] <= s_axis_tdata[HDR_EVENT_LSB+:ID_W];
  end

  // IDS OF A WINDOW
  // The close carries the majority IDs of its window, lane 0 winning a tie,
  // so the lane 0 check below holds only where no lane disagrees.
  assign header_slot = early ? !slot[0] : slot[0];

  always_comb begin
    any_next = window_any[header_slot];
    first_id_next = window_id[header_slot];
    agree_next = window_agree[header_slot];
    for (int lane = 0; lane < N_LANE; lane++) begin
      if (header_in[lane]) begin
        if (!any_next) begin
          any_next = 1'b1;
          first_id_next = s_axis_tdata[lane*LANE_DATA_W+HDR_EVENT_LSB+:ID_W];
        end else if (s_axis_tdata[lane*LANE_DATA_W+HDR_EVENT_LSB+:ID_W] != first_id_next) begin
          agree_next = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_any <= '0;
      window_agree <= '1;
    end else begin
      window_any[header_slot] <= any_next;
      window_agree[header_slot] <= agree_next;
      if (locked && phase == EVENT_PERIOD - SKEW_MAX - 1) begin
        window_any[!slot[0]] <= 1'b0;
        window_agree[!slot[0]] <= 1'b1;
      end
    end
    window_id[header_slot] <= first_id_next;
  end

  // STARTS
  logic started;
  int since;
  logic [TAG_W-1:0] last_tag;
  logic [CLOSE_DELAY:1] start_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      since <= 0;
      last_tag <= '0;
      start_hist <= '0;
    end else begin
      start_hist <= {start_hist[CLOSE_DELAY-1:1], m_raw_start};
      if (m_raw_start) begin
        started <= 1'b1;
        since <= 1;
        last_tag <= m_raw_tag;
      end else if (since < 255) begin
        since <= since + 1;
      end
    end
  end

  raw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_raw_start && started |-> since >= EVENT_PERIOD)
  else $error("raw start %0d cycles after the previous one", since);

  raw_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_raw_start |-> m_raw_tag == (started ? last_tag + 1'b1 : TAG_W'(0)))
  else $error("raw start tag %0d after %0d", m_raw_tag, last_tag);

  raw_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_raw_start && started |-> m_raw_tag == last_tag)
  else $error("raw tag changed between starts");

  raw_valid_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_raw_valid != '0 |-> m_raw_start || (started && since <= T_STUB_CLOSE))
  else $error("raw stub %0d cycles after the start", since);

  close_time :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid == start_hist[CLOSE_DELAY])
  else $error("close not %0d cycles after the raw start", CLOSE_DELAY);

  close_tag_match :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> close_tag == last_tag)
  else $error("close tag %0d, start tag %0d", close_tag, last_tag);

  raw_start_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      grid_ok |-> m_raw_start == (locked && phase == START_PHASE))
  else $error("raw start off the slot grid, phase %0d", phase);

  raw_tag_is_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      grid_ok && m_raw_start |-> m_raw_tag == slot)
  else $error("raw start tag %0d in slot %0d", m_raw_tag, slot);

  close_ids_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      grid_ok && close_valid && window_agree[!slot[0]] |->
      {close_bunch_id, close_event_id} == lane0_id[!slot[0]])
  else $error("close IDs are not those of the lane 0 header");

  // SLOT TIMER WITH UNLOCK
  // The starts against the slot timer rules in every case, unlock and relock
  // included. A port header is taken one cycle later, with CTRL of that
  // cycle, as the lane input register takes it. A second header of a lane
  // in one window is late.
  localparam integer MISS_UNLOCK = 4;
  localparam integer RAW_DELAY = SLOT_START + L_IN - L_FMT - 1 - SKEW_MAX;
  localparam integer LOCK_WAIT = EVENT_PERIOD + 2;

  logic [N_LANE-1:0] timer_header;
  logic timer_locked;
  int timer_phase;
  logic [TAG_W-1:0] timer_tag;
  logic timer_released;
  logic timer_hit;
  logic [N_LANE-1:0] timer_seen;
  int timer_miss;
  logic timer_pending;
  int since_release;
  logic timer_request;
  logic timer_in_window;
  logic timer_window_end;
  logic timer_lock_ready;
  logic [N_LANE-1:0] timer_joined;
  logic timer_hit_now;

  assign timer_request = cfg_relock || !cfg_en;
  assign timer_in_window = timer_locked &&
      (timer_phase >= EVENT_PERIOD - SKEW_MAX || timer_phase <= SKEW_MAX);
  assign timer_window_end = timer_locked && timer_phase == SKEW_MAX;
  assign timer_lock_ready = (!timer_locked || (cfg_relock && !timer_in_window)) && cfg_en &&
      (!timer_released || since_release >= LOCK_WAIT);
  assign timer_joined = !cfg_en ? '0 : timer_lock_ready ? timer_header :
      timer_in_window ? timer_header & ~timer_seen : '0;
  assign timer_hit_now = timer_hit || timer_joined != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_header <= '0;
      timer_locked <= 1'b0;
      timer_phase <= 0;
      timer_tag <= '0;
      timer_released <= 1'b0;
      timer_hit <= 1'b0;
      timer_seen <= '0;
      timer_miss <= 0;
      timer_pending <= 1'b0;
      since_release <= 0;
    end else begin
      timer_header <= header_in;
      if (since_release < 255) since_release <= since_release + 1;

      if (timer_lock_ready && timer_joined != '0) begin
        timer_locked <= 1'b1;
        timer_phase <= 1;
        timer_hit <= 1'b1;
        timer_seen <= timer_joined;
        timer_miss <= 0;
        timer_pending <= 1'b0;
      end else if (timer_locked) begin
        timer_phase <= timer_phase == EVENT_PERIOD - 1 ? 0 : timer_phase + 1;
        if (timer_window_end) begin
          timer_hit <= 1'b0;
          timer_seen <= '0;
          timer_pending <= 1'b0;
          timer_miss <= timer_hit_now ? 0 : timer_miss + 1;
          if (timer_pending || timer_request ||
              (!timer_hit_now && timer_miss == MISS_UNLOCK - 1)) begin
            timer_locked <= 1'b0;
          end
          if (timer_hit_now) begin
            timer_tag <= timer_tag + 1'b1;
            timer_released <= 1'b1;
            since_release <= 1;
          end
        end else if (timer_in_window) begin
          timer_hit <= timer_hit_now;
          timer_seen <= timer_seen | timer_joined;
          timer_pending <= timer_pending || timer_request;
        end else if (timer_request) begin
          timer_locked <= 1'b0;
        end
      end
    end
  end

  raw_start_on_timer :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_raw_start == (timer_released && since_release == RAW_DELAY))
  else $error("raw start %0d cycles after the last release", since_release);

  raw_tag_on_timer :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_raw_start |-> m_raw_tag == timer_tag - 1'b1)
  else $error("raw start tag %0d, %0d events released", m_raw_tag, timer_tag);

endmodule

module mtf_stub_fmt_event_chk (
    clk,
    rst_n,
    s_raw_valid,
    s_raw_start,
    s_raw_tag,
    m_fs_valid,
    m_fs_start,
    m_fs_tag
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_raw_valid;
  input logic s_raw_start;
  input logic [TAG_W-1:0] s_raw_tag;
  input logic [N_LANE-1:0] m_fs_valid;
  input logic m_fs_start;
  input logic [TAG_W-1:0] m_fs_tag;

  logic in_started;
  int in_since;
  logic [TAG_W-1:0] in_tag;
  logic out_started;
  int out_since;
  logic [TAG_W-1:0] out_tag;
  logic [L_FMT:1] start_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_started <= 1'b0;
      in_since <= 0;
      in_tag <= '0;
      out_started <= 1'b0;
      out_since <= 0;
      out_tag <= '0;
      start_hist <= '0;
    end else begin
      start_hist <= {start_hist[L_FMT-1:1], s_raw_start};
      if (s_raw_start) begin
        in_started <= 1'b1;
        in_since <= 1;
        in_tag <= s_raw_tag;
      end else if (in_since < 255) begin
        in_since <= in_since + 1;
      end
      if (m_fs_start) begin
        out_started <= 1'b1;
        out_since <= 1;
        out_tag <= m_fs_tag;
      end else if (out_since < 255) begin
        out_since <= out_since + 1;
      end
    end
  end

  // INPUT
  raw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_raw_start && in_started |-> in_since >= EVENT_PERIOD)
  else $error("raw start %0d cycles after the previous one", in_since);

  raw_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_raw_start |-> s_raw_tag == (in_started ? in_tag + 1'b1 : TAG_W'(0)))
  else $error("raw start tag %0d after %0d", s_raw_tag, in_tag);

  raw_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_raw_start && in_started |-> s_raw_tag == in_tag)
  else $error("raw tag changed between starts");

  raw_valid_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_raw_valid != '0 |-> s_raw_start || (in_started && in_since <= T_STUB_CLOSE))
  else $error("raw stub %0d cycles after the start", in_since);

  // OUTPUT
  fs_start_delay :
  assert property (@(posedge clk) disable iff (!rst_n) m_fs_start == start_hist[L_FMT])
  else $error("formatted start not %0d cycles after the raw start", L_FMT);

  fs_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fs_start && out_started |-> out_since >= EVENT_PERIOD)
  else $error("formatted start %0d cycles after the previous one", out_since);

  fs_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fs_start |-> m_fs_tag == (out_started ? out_tag + 1'b1 : TAG_W'(0)))
  else $error("formatted start tag %0d after %0d", m_fs_tag, out_tag);

  fs_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_fs_start && out_started |-> m_fs_tag == out_tag)
  else $error("formatted tag changed between starts");

  fs_valid_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fs_valid != '0 |-> m_fs_start || (out_started && out_since <= T_STUB_CLOSE))
  else $error("formatted stub %0d cycles after the start", out_since);

endmodule

module mtf_stub_buf_event_chk (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_start,
    s_fs_tag,
    close_valid,
    close_tag,
    close_event_id,
    close_bunch_id,
    m_good_valid,
    m_good_tag,
    m_rec_valid,
    m_rec_tag,
    m_rec_event_id,
    m_rec_bunch_id,
    m_rp_valid,
    m_rp_slot,
    m_rp_start,
    m_rp_tag
);

  `include "mtf_defs.vh"

  localparam integer HIST = T_REPLAY;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_fs_valid;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic close_valid;
  input logic [TAG_W-1:0] close_tag;
  input logic [EVENT_ID_W-1:0] close_event_id;
  input logic [BUNCH_ID_W-1:0] close_bunch_id;
  input logic m_good_valid;
  input logic [TAG_W-1:0] m_good_tag;
  input logic m_rec_valid;
  input logic [TAG_W-1:0] m_rec_tag;
  input logic [EVENT_ID_W-1:0] m_rec_event_id;
  input logic [BUNCH_ID_W-1:0] m_rec_bunch_id;
  input logic [N_LANE-1:0] m_rp_valid;
  input logic [SLOT_W-1:0] m_rp_slot;
  input logic m_rp_start;
  input logic [TAG_W-1:0] m_rp_tag;

  logic started;
  int since;
  logic [TAG_W-1:0] last_tag;
  logic [HIST:1] start_hist;
  logic [TAG_W-1:0] tag_hist[HIST+1];
  logic [EVENT_ID_W-1:0] held_event_id;
  logic [BUNCH_ID_W-1:0] held_bunch_id;
  logic rec_started;
  logic [TAG_W-1:0] rec_tag;
  logic rp_started;
  logic [TAG_W-1:0] rp_tag;
  int rp_since;
  logic rp_window;

  assign rp_window = m_rp_start || (rp_started && rp_since < N_STUB);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      since <= 0;
      last_tag <= '0;
      start_hist <= '0;
      rec_started <= 1'b0;
      rec_tag <= '0;
      rp_started <= 1'b0;
      rp_tag <= '0;
      rp_since <= 0;
    end else begin
      start_hist <= {start_hist[HIST-1:1], s_fs_start};
      if (s_fs_start) begin
        started <= 1'b1;
        since <= 1;
        last_tag <= s_fs_tag;
      end else if (since < 255) begin
        since <= since + 1;
      end
      if (m_rec_valid) begin
        rec_started <= 1'b1;
        rec_tag <= m_rec_tag;
      end
      if (m_rp_start) begin
        rp_started <= 1'b1;
        rp_tag <= m_rp_tag;
        rp_since <= 1;
      end else if (rp_since < 255) begin
        rp_since <= rp_since + 1;
      end
    end
    tag_hist[1] <= s_fs_tag;
    for (int age = 2; age <= HIST; age++) tag_hist[age] <= tag_hist[age-1];
    if (close_valid) begin
      held_event_id <= close_event_id;
      held_bunch_id <= close_bunch_id;
    end
  end

  // INPUT
  fs_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start && started |-> since >= EVENT_PERIOD)
  else $error("start %0d cycles after the previous one", since);

  fs_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start |-> s_fs_tag == (started ? last_tag + 1'b1 : TAG_W'(0)))
  else $error("start tag %0d after %0d", s_fs_tag, last_tag);

  fs_valid_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_valid != '0 |-> s_fs_start || (started && since <= T_STUB_CLOSE))
  else $error("stub %0d cycles after the start", since);

  close_time :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid == start_hist[T_CLOSE-1])
  else $error("close not at S_F + T_CLOSE - 1");

  close_tag_match :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> close_tag == last_tag)
  else $error("close tag %0d, start tag %0d", close_tag, last_tag);

  // OUTPUT
  good_time :
  assert property (@(posedge clk) disable iff (!rst_n) m_good_valid == start_hist[T_CLOSE])
  else $error("good mask not at S_F + T_CLOSE");

  good_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_good_valid |-> m_good_tag == last_tag)
  else $error("good mask tag %0d, start tag %0d", m_good_tag, last_tag);

  rec_time :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid == start_hist[T_RECORD])
  else $error("record not at S_F + T_RECORD");

  rec_tag_is_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid |-> m_rec_tag == tag_hist[T_RECORD])
  else $error("record tag %0d, start tag %0d", m_rec_tag, tag_hist[T_RECORD]);

  rec_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid |-> m_rec_tag == (rec_started ? rec_tag + 1'b1 : TAG_W'(0)))
  else $error("record tag %0d after %0d", m_rec_tag, rec_tag);

  rec_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid |-> m_rec_event_id == held_event_id && m_rec_bunch_id == held_bunch_id)
  else $error("record IDs differ from those of the close");

  rp_time :
  assert property (@(posedge clk) disable iff (!rst_n) m_rp_start == start_hist[T_REPLAY])
  else $error("replay not at S_F + T_REPLAY");

  rp_tag_is_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rp_start |-> m_rp_tag == tag_hist[T_REPLAY])
  else $error("replay tag %0d, start tag %0d", m_rp_tag, tag_hist[T_REPLAY]);

  rp_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rp_start |-> m_rp_tag == (rp_started ? rp_tag + 1'b1 : TAG_W'(0)))
  else $error("replay tag %0d after %0d", m_rp_tag, rp_tag);

  rp_valid_window :
  assert property (@(posedge clk) disable iff (!rst_n) m_rp_valid != '0 |-> rp_window)
  else $error("replayed stub outside the replay window");

  rp_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_window |-> m_rp_slot == SLOT_W'(m_rp_start ? 0 : rp_since))
  else $error("replay slot %0d in replay cycle %0d", m_rp_slot, rp_since);

endmodule

module mtf_ht_event_chk (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_start,
    s_fs_tag,
    s_good_valid,
    s_good_tag,
    m_cand_valid,
    m_cand_tag,
    m_cand_count,
    m_cand_ovf
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_fs_valid;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic s_good_valid;
  input logic [TAG_W-1:0] s_good_tag;
  input logic m_cand_valid;
  input logic [TAG_W-1:0] m_cand_tag;
  input logic [NCAND_W-1:0] m_cand_count;
  input logic m_cand_ovf;

  logic started;
  int since;
  logic [TAG_W-1:0] last_tag;
  logic [T_CAND_READY:1] start_hist;
  logic [TAG_W-1:0] tag_hist[T_CAND_READY+1];
  logic out_started;
  logic [TAG_W-1:0] out_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      since <= 0;
      last_tag <= '0;
      start_hist <= '0;
      out_started <= 1'b0;
      out_tag <= '0;
    end else begin
      start_hist <= {start_hist[T_CAND_READY-1:1], s_fs_start};
      if (s_fs_start) begin
        started <= 1'b1;
        since <= 1;
        last_tag <= s_fs_tag;
      end else if (since < 255) begin
        since <= since + 1;
      end
      if (m_cand_valid) begin
        out_started <= 1'b1;
        out_tag <= m_cand_tag;
      end
    end
    tag_hist[1] <= s_fs_tag;
    for (int age = 2; age <= T_CAND_READY; age++) tag_hist[age] <= tag_hist[age-1];
  end

  // INPUT
  fs_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start && started |-> since >= EVENT_PERIOD)
  else $error("start %0d cycles after the previous one", since);

  fs_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start |-> s_fs_tag == (started ? last_tag + 1'b1 : TAG_W'(0)))
  else $error("start tag %0d after %0d", s_fs_tag, last_tag);

  fs_valid_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_valid != '0 |-> s_fs_start || (started && since <= T_STUB_CLOSE))
  else $error("stub %0d cycles after the start", since);

  good_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_good_valid == start_hist[T_CLOSE])
  else $error("good mask not at S_F + T_CLOSE");

  good_tag :
  assert property (@(posedge clk) disable iff (!rst_n) s_good_valid |-> s_good_tag == last_tag)
  else $error("good mask tag %0d, start tag %0d", s_good_tag, last_tag);

  // OUTPUT
  cand_time :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_valid == start_hist[T_CAND_READY])
  else $error("candidate set not at S_F + T_CAND_READY");

  cand_tag_is_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |-> m_cand_tag == tag_hist[T_CAND_READY])
  else $error("candidate tag %0d, start tag %0d", m_cand_tag, tag_hist[T_CAND_READY]);

  cand_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |-> m_cand_tag == (out_started ? out_tag + 1'b1 : TAG_W'(0)))
  else $error("candidate tag %0d after %0d", m_cand_tag, out_tag);

  cand_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |-> int'(m_cand_count) <= N_CAND &&
      (!m_cand_ovf || int'(m_cand_count) == N_CAND))
  else $error("candidate count %0d with overflow %0d", m_cand_count, m_cand_ovf);

endmodule

bind mtf_link_rx mtf_link_rx_event_chk u_mtf_link_rx_event_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .cfg_en        (cfg_en),
    .cfg_relock    (cfg_relock),
    .m_raw_valid   (m_raw_valid),
    .m_raw_start   (m_raw_start),
    .m_raw_tag     (m_raw_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id)
);

bind mtf_stub_fmt mtf_stub_fmt_event_chk u_mtf_stub_fmt_event_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_raw_valid(s_raw_valid),
    .s_raw_start(s_raw_start),
    .s_raw_tag  (s_raw_tag),
    .m_fs_valid (m_fs_valid),
    .m_fs_start (m_fs_start),
    .m_fs_tag   (m_fs_tag)
);

bind mtf_stub_buf mtf_stub_buf_event_chk u_mtf_stub_buf_event_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_fs_valid    (s_fs_valid),
    .s_fs_start    (s_fs_start),
    .s_fs_tag      (s_fs_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id),
    .m_good_valid  (m_good_valid),
    .m_good_tag    (m_good_tag),
    .m_rec_valid   (m_rec_valid),
    .m_rec_tag     (m_rec_tag),
    .m_rec_event_id(m_rec_event_id),
    .m_rec_bunch_id(m_rec_bunch_id),
    .m_rp_valid    (m_rp_valid),
    .m_rp_slot     (m_rp_slot),
    .m_rp_start    (m_rp_start),
    .m_rp_tag      (m_rp_tag)
);

bind mtf_ht mtf_ht_event_chk u_mtf_ht_event_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_fs_valid  (s_fs_valid),
    .s_fs_start  (s_fs_start),
    .s_fs_tag    (s_fs_tag),
    .s_good_valid(s_good_valid),
    .s_good_tag  (s_good_tag),
    .m_cand_valid(m_cand_valid),
    .m_cand_tag  (m_cand_tag),
    .m_cand_count(m_cand_count),
    .m_cand_ovf  (m_cand_ovf)
);
