// Concurrent twins of the formal properties in formal/, bound into the units for simulation.

// STUB BUFFER
module mtf_formal_stub_buf_props (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_stub,
    s_fs_start,
    s_fs_tag,
    close_valid,
    close_status,
    fill_active_reg,
    fill_bank_reg,
    read_active_reg,
    read_bank_reg,
    next_bank_reg,
    bank_state_reg,
    write_en,
    write_bank,
    m_good_valid,
    m_good_tag,
    m_good_mask,
    m_rec_valid,
    m_rec_tag,
    m_rec_n_stubs,
    m_rp_valid,
    m_rp_stub,
    m_rp_slot,
    m_rp_start,
    m_rp_tag
);

  `include "mtf_defs.vh"

  localparam integer N_BANK = 3;
  localparam integer BANK_W = 2;
  localparam integer HIST = T_REPLAY + N_STUB;
  localparam integer REPLAY_END = T_REPLAY + N_STUB - 1;
  localparam integer N_SHADOW = 4;  // events held by the shadow store
  localparam logic [1:0] BANK_FREE = 2'd0;
  localparam logic [1:0] BANK_FILL = 2'd1;
  localparam logic [1:0] BANK_REPLAY = 2'd3;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_fs_valid;
  input logic [N_LANE*FSTUB_W-1:0] s_fs_stub;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic close_valid;
  input logic [N_LANE*LSTAT_W-1:0] close_status;
  input logic fill_active_reg;
  input logic [BANK_W-1:0] fill_bank_reg;
  input logic read_active_reg;
  input logic [BANK_W-1:0] read_bank_reg;
  input logic [BANK_W-1:0] next_bank_reg;
  input logic [1:0] bank_state_reg[N_BANK];
  input logic [N_LANE-1:0] write_en;
  input logic [BANK_W-1:0] write_bank;
  input logic m_good_valid;
  input logic [TAG_W-1:0] m_good_tag;
  input logic [N_LANE-1:0] m_good_mask;
  input logic m_rec_valid;
  input logic [TAG_W-1:0] m_rec_tag;
  input logic [NSTUBS_W-1:0] m_rec_n_stubs;
  input logic [N_LANE-1:0] m_rp_valid;
  input logic [N_LANE*FSTUB_W-1:0] m_rp_stub;
  input logic [SLOT_W-1:0] m_rp_slot;
  input logic m_rp_start;
  input logic [TAG_W-1:0] m_rp_tag;

  // BANK OWNERSHIP
  fill_not_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_active_reg && read_active_reg |-> fill_bank_reg != read_bank_reg);
  start_not_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start && read_active_reg |-> next_bank_reg != read_bank_reg);
  start_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start && fill_active_reg |-> next_bank_reg != fill_bank_reg);
  start_takes_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start |-> bank_state_reg[next_bank_reg] == BANK_FREE);
  fill_owns_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_active_reg |-> bank_state_reg[fill_bank_reg] == BANK_FILL);
  read_owns_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_active_reg |-> bank_state_reg[read_bank_reg] == BANK_REPLAY);
  ram_bank_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_en != '0 && read_active_reg |-> write_bank != read_bank_reg);

  // EVENT OUTPUTS, EXACTLY ONCE AND ON TIME
  logic [HIST:1] start_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) start_hist <= '0;
    else start_hist <= {start_hist[HIST-1:1], s_fs_start};
  end

  good_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_good_valid == start_hist[T_CLOSE]);
  record_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid == start_hist[T_RECORD]);
  replay_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_rp_start == start_hist[T_REPLAY]);
  replay_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rp_valid != '0 |-> start_hist[REPLAY_END:T_REPLAY] != '0);

  // SHADOW STORE
  // Every event's stubs, counts, good lanes and tag, kept by start order.
  logic [FSTUB_W-1:0] shadow_stub[N_SHADOW][N_LANE][N_STUB];
  logic [COUNT_W-1:0] shadow_count[N_SHADOW][N_LANE];
  logic [N_LANE-1:0] shadow_good[N_SHADOW];
  logic [TAG_W-1:0] shadow_tag[N_SHADOW];
  int unsigned fill_index;
  int unsigned good_index;
  int unsigned record_index;
  int unsigned replay_index;
  int since_start;
  int since_replay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_index   <= 0;
      good_index   <= 0;
      record_index <= 0;
      replay_index <= 0;
      since_start  <= 2 * EVENT_PERIOD;
      since_replay <= N_STUB;
    end else begin
      if (s_fs_start) begin
        fill_index <= fill_index + 1;
        since_start <= 1;
        shadow_tag[fill_index%N_SHADOW] <= s_fs_tag;
        for (int lane = 0; lane < N_LANE; lane++) begin
          shadow_count[fill_index%N_SHADOW][lane] <= COUNT_W'(s_fs_valid[lane]);
          if (s_fs_valid[lane]) begin
            shadow_stub[fill_index%N_SHADOW][lane][0] <= s_fs_stub[lane*FSTUB_W+:FSTUB_W];
          end
        end
      end else begin
        if (since_start < 2 * EVENT_PERIOD) since_start <= since_start + 1;
        if (since_start <= T_STUB_CLOSE) begin
          for (int lane = 0; lane < N_LANE; lane++) begin
            automatic int event_index = (fill_index + N_SHADOW - 1) % N_SHADOW;
            automatic logic [COUNT_W-1:0] count = shadow_count[event_index][lane];
            if (s_fs_valid[lane] && count != COUNT_W'(N_STUB)) begin
              shadow_stub[event_index][lane][count[SLOT_W-1:0]] <= s_fs_stub[lane*FSTUB_W+:FSTUB_W];
              shadow_count[event_index][lane] <= count + 1'b1;
            end
          end
        end
      end
      if (close_valid) begin
        for (int lane = 0; lane < N_LANE; lane++) begin
          shadow_good[(fill_index+N_SHADOW-1)%N_SHADOW][lane] <=
              close_status[lane*LSTAT_W+:LSTAT_W] == LSTAT_OK;
        end
      end
      if (m_good_valid) good_index <= good_index + 1;
      if (m_rec_valid) record_index <= record_index + 1;
      if (m_rp_start) begin
        replay_index <= replay_index + 1;
        since_replay <= 1;
      end else if (since_replay < N_STUB) begin
        since_replay <= since_replay + 1;
      end
    end
  end

  // TRACKED EVENT OUTPUTS
  logic [NSTUBS_W-1:0] record_total;
  int replay_event;
  int replay_slot;
  logic [N_LANE-1:0] replay_expect;
  logic replay_data_ok;

  always_comb begin
    record_total = '0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      if (shadow_good[record_index%N_SHADOW][lane]) begin
        record_total = record_total + NSTUBS_W'(shadow_count[record_index%N_SHADOW][lane]);
      end
    end
    replay_event = m_rp_start ? replay_index % N_SHADOW : (replay_index + N_SHADOW - 1) % N_SHADOW;
    replay_slot = m_rp_start ? 0 : since_replay;
    replay_data_ok = 1'b1;
    for (int lane = 0; lane < N_LANE; lane++) begin
      replay_expect[lane] = replay_slot < N_STUB && shadow_good[replay_event][lane] &&
          shadow_count[replay_event][lane] > COUNT_W'(replay_slot);
      if (replay_expect[lane] && m_rp_stub[lane*FSTUB_W+:FSTUB_W] !=
          shadow_stub[replay_event][lane][replay_slot%N_STUB]) begin
        replay_data_ok = 1'b0;
      end
    end
  end

  good_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_good_valid |-> m_good_tag == shadow_tag[good_index%N_SHADOW]);
  good_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_good_valid |-> m_good_mask == shadow_good[good_index%N_SHADOW]);
  record_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid |-> m_rec_tag == shadow_tag[record_index%N_SHADOW]);
  record_count :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> m_rec_n_stubs == record_total);
  replay_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rp_start |-> m_rp_tag == shadow_tag[replay_event]);
  replay_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rp_valid != '0 |-> int'(m_rp_slot) == replay_slot);
  replay_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_hist[REPLAY_END:T_REPLAY] != '0 && replay_slot < N_STUB |-> m_rp_valid == replay_expect);
  replay_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_rp_valid != '0 |-> replay_data_ok);

endmodule

bind mtf_stub_buf mtf_formal_stub_buf_props u_mtf_formal_stub_buf_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_fs_valid     (s_fs_valid),
    .s_fs_stub      (s_fs_stub),
    .s_fs_start     (s_fs_start),
    .s_fs_tag       (s_fs_tag),
    .close_valid    (close_valid),
    .close_status   (close_status),
    .fill_active_reg(fill_active_reg),
    .fill_bank_reg  (fill_bank_reg),
    .read_active_reg(read_active_reg),
    .read_bank_reg  (read_bank_reg),
    .next_bank_reg  (next_bank_reg),
    .bank_state_reg (bank_state_reg),
    .write_en       (write_en),
    .write_bank     (write_bank),
    .m_good_valid   (m_good_valid),
    .m_good_tag     (m_good_tag),
    .m_good_mask    (m_good_mask),
    .m_rec_valid    (m_rec_valid),
    .m_rec_tag      (m_rec_tag),
    .m_rec_n_stubs  (m_rec_n_stubs),
    .m_rp_valid     (m_rp_valid),
    .m_rp_stub      (m_rp_stub),
    .m_rp_slot      (m_rp_slot),
    .m_rp_start     (m_rp_start),
    .m_rp_tag       (m_rp_tag)
);

// HOUGH UNIT
module mtf_formal_ht_props (
    clk,
    rst_n,
    s_fs_start,
    s_fs_tag,
    m_cand_valid,
    m_cand_tag,
    m_cand_count,
    m_cand_ovf,
    m_cand_data
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic m_cand_valid;
  input logic [TAG_W-1:0] m_cand_tag;
  input logic [NCAND_W-1:0] m_cand_count;
  input logic m_cand_ovf;
  input logic [N_CAND*CREC_W-1:0] m_cand_data;

  logic [T_CAND_READY:1] start_hist;
  logic [T_CAND_READY:1][TAG_W-1:0] tag_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) start_hist <= '0;
    else start_hist <= {start_hist[T_CAND_READY-1:1], s_fs_start};
    tag_hist <= {tag_hist[T_CAND_READY-1:1], s_fs_tag};
  end

  set_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_valid == start_hist[T_CAND_READY]);
  set_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |-> m_cand_tag == tag_hist[T_CAND_READY]);
  set_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |-> m_cand_count <= NCAND_W'(N_CAND) &&
      (!m_cand_ovf || m_cand_count == NCAND_W'(N_CAND)));

  for (genvar first = 0; first < N_CAND; first++) begin : g_first
    for (genvar second = first + 1; second < N_CAND; second++) begin : g_second
      cell_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_cand_valid && m_cand_count > NCAND_W'(second) |->
          m_cand_data[first*CREC_W+CR_COL_LSB+:COL_W+BIN_W] !=
          m_cand_data[second*CREC_W+CR_COL_LSB+:COL_W+BIN_W]);
    end
  end

endmodule

bind mtf_ht mtf_formal_ht_props u_mtf_formal_ht_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_fs_start  (s_fs_start),
    .s_fs_tag    (s_fs_tag),
    .m_cand_valid(m_cand_valid),
    .m_cand_tag  (m_cand_tag),
    .m_cand_count(m_cand_count),
    .m_cand_ovf  (m_cand_ovf),
    .m_cand_data (m_cand_data)
);

// KALMAN UNIT
module mtf_formal_kf_props (
    clk,
    rst_n,
    s_job_valid,
    s_job_data,
    s_job_tag,
    s_jev_valid,
    s_jev_tag,
    eng_start_reg,
    m_res_valid,
    m_res_data,
    m_res_tag,
    m_kev_valid,
    m_kev_tag,
    m_kev_flags
);

  `include "mtf_defs.vh"

  localparam integer RETIRE = N_ROUND * KF_RING;
  localparam integer KEV_DELAY = T_FIT_DEADLINE - T_JEV;
  localparam integer LAST_RETIRE = KEV_DELAY + RETIRE;
  localparam longint RETIRE_CYCLES = longint'(RETIRE);
  localparam longint KEV_CYCLES = longint'(KEV_DELAY);
  localparam longint LAST_CYCLES = longint'(LAST_RETIRE);

  input logic clk;
  input logic rst_n;
  input logic [N_COMB-1:0] s_job_valid;
  input logic [N_COMB*JOB_W-1:0] s_job_data;
  input logic [TAG_W-1:0] s_job_tag;
  input logic s_jev_valid;
  input logic [TAG_W-1:0] s_jev_tag;
  input logic [N_ENGINE-1:0] eng_start_reg;
  input logic [N_COMB-1:0] m_res_valid;
  input logic [N_COMB*RES_W-1:0] m_res_data;
  input logic [N_COMB*TAG_W-1:0] m_res_tag;
  input logic m_kev_valid;
  input logic [TAG_W-1:0] m_kev_tag;
  input logic [EVF_W-1:0] m_kev_flags;

  // STARTS BY LANE
  logic [N_COMB-1:0] start_lane;
  always_comb begin
    start_lane = '0;
    for (int engine = 0; engine < N_ENGINE; engine++) begin
      start_lane[engine%N_COMB] = start_lane[engine%N_COMB] || eng_start_reg[engine];
    end
  end

  // MARKERS AND RETIRE LATENCY
  logic [KEV_DELAY:1] jev_hist;
  logic [KEV_DELAY:1][TAG_W-1:0] jev_tag_hist;
  logic [RETIRE:1][N_COMB-1:0] start_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jev_hist   <= '0;
      start_hist <= '0;
    end else begin
      jev_hist   <= {jev_hist[KEV_DELAY-1:1], s_jev_valid};
      start_hist <= {start_hist[RETIRE-1:1], start_lane};
    end
    jev_tag_hist <= {jev_tag_hist[KEV_DELAY-1:1], s_jev_tag};
  end

  marker_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_kev_valid == jev_hist[KEV_DELAY]);
  marker_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_kev_valid |-> m_kev_tag == jev_tag_hist[KEV_DELAY]);
  retire_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_valid == start_hist[RETIRE]);

  // INPUT SCHEDULE
  // The job checks hold for the input schedule of the formal proof: markers at
  // least a slot apart, and the jobs of an event within N_CAND cycles after
  // its marker, with its tag. A bench that breaks it (an overload test) turns
  // them off until the next reset.
  logic legal;
  logic marked;
  int since_marker;
  logic [TAG_W-1:0] open_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      legal <= 1'b1;
      marked <= 1'b0;
      since_marker <= 0;
    end else begin
      if (legal && ((s_jev_valid && marked && since_marker < EVENT_PERIOD) ||
                    (s_job_valid != '0 && (!marked || s_jev_valid || since_marker > N_CAND ||
                                           s_job_tag != open_tag)))) begin
        legal <= 1'b0;
        $display("NOTE %m: input schedule outside the formal assumptions at %0t, job checks off",
                 $time);
      end
      if (s_jev_valid) begin
        marked <= 1'b1;
        since_marker <= 1;
        open_tag <= s_jev_tag;
      end else if (since_marker < 2 * EVENT_PERIOD) begin
        since_marker <= since_marker + 1;
      end
    end
  end

  // JOB SCOREBOARD
  // Jobs in arrival order. A result must be the oldest job still waiting,
  // after the jobs whose deadline has passed have been dropped. Every job
  // retires once inside its window, or its event's marker carries FIT_DROP.
  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [FIT_ID_W-1:0] fit_id;
    longint arrival;
    longint marker;
  } job_t;

  job_t jobs[$];
  longint now;
  longint marker_time[1<<TAG_W];
  logic drop_flag[1<<TAG_W];
  logic retire_ok;
  logic window_ok;
  logic drop_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs.delete();
      now <= 0;
      retire_ok <= 1'b1;
      window_ok <= 1'b1;
      drop_ok <= 1'b1;
    end else begin
      now <= now + 1;
      if (s_jev_valid) begin
        marker_time[s_jev_tag] = now;
        drop_flag[s_jev_tag]   = 1'b0;
      end
      if (m_kev_valid) drop_flag[m_kev_tag] = m_kev_flags[EVF_FIT_DROP_BIT];

      // a job whose last retire cycle has passed was dropped
      while (jobs.size() > 0 && now > jobs[0].marker + LAST_CYCLES) begin
        if (!drop_flag[jobs[0].tag]) drop_ok <= 1'b0;
        void'(jobs.pop_front());
      end

      for (int lane = 0; lane < N_COMB; lane++) begin
        if (m_res_valid[lane]) begin
          automatic logic [TAG_W-1:0] tag = m_res_tag[lane*TAG_W+:TAG_W];
          automatic logic [FIT_ID_W-1:0] fit_id = m_res_data[lane*RES_W+TRK_FIT_ID_LSB+:FIT_ID_W];
          automatic int found = -1;
          for (int k = 0; k < jobs.size() && found < 0; k++) begin
            if (jobs[k].tag == tag && jobs[k].fit_id == fit_id) found = k;
          end
          if (found < 0) begin
            retire_ok <= 1'b0;
          end else begin
            // older jobs of the same event cannot be overtaken
            for (int k = 0; k < found; k++) begin
              if (jobs[k].tag == tag || now <= jobs[k].marker + KEV_CYCLES) retire_ok <= 1'b0;
            end
            if (now <= jobs[found].arrival + RETIRE_CYCLES ||
                now > jobs[found].marker + LAST_CYCLES) begin
              window_ok <= 1'b0;
            end
            for (int k = 0; k < found; k++) begin
              if (!drop_flag[jobs[0].tag]) drop_ok <= 1'b0;
              void'(jobs.pop_front());
            end
            void'(jobs.pop_front());
          end
        end
      end

      for (int lane = 0; lane < N_COMB; lane++) begin
        if (s_job_valid[lane]) begin
          jobs.push_back('{s_job_tag, s_job_data[lane*JOB_W+JB_FIT_ID_LSB+:FIT_ID_W], now,
                         marker_time[s_job_tag]});
        end
      end
    end
  end

  retire_once_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !legal) retire_ok);
  retire_window :
  assert property (@(posedge clk) disable iff (!rst_n || !legal) window_ok);
  drop_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || !legal) drop_ok);

endmodule

bind mtf_kf mtf_formal_kf_props u_mtf_formal_kf_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_job_valid  (s_job_valid),
    .s_job_data   (s_job_data),
    .s_job_tag    (s_job_tag),
    .s_jev_valid  (s_jev_valid),
    .s_jev_tag    (s_jev_tag),
    .eng_start_reg(eng_start_reg),
    .m_res_valid  (m_res_valid),
    .m_res_data   (m_res_data),
    .m_res_tag    (m_res_tag),
    .m_kev_valid  (m_kev_valid),
    .m_kev_tag    (m_kev_tag),
    .m_kev_flags  (m_kev_flags)
);

// KALMAN ENGINE
module mtf_formal_kf_engine_props (
    clk,
    rst_n,
    ring_slot,
    start,
    busy_reg
);

  `include "mtf_defs.vh"

  localparam integer RING_W = $clog2(KF_RING);

  input logic clk;
  input logic rst_n;
  input logic [RING_W-1:0] ring_slot;
  input logic start;
  input logic [KF_RING-1:0] busy_reg;

  start_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_reg[ring_slot]);

endmodule

bind mtf_kf_engine mtf_formal_kf_engine_props u_mtf_formal_kf_engine_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .ring_slot(ring_slot),
    .start    (start),
    .busy_reg (busy_reg)
);

// EVENT CHAIN
module mtf_formal_event_props (
    clk,
    rst_n,
    raw_start,
    raw_tag,
    close_valid,
    close_tag,
    close_event_id,
    close_bunch_id,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready
);

  `include "mtf_defs.vh"

  localparam integer HEADER_DELAY = D_OUT - (L_IN - L_FMT);  // raw start to the header
  localparam integer NTRACKS_W = 5;
  localparam integer VTX_AFTER = D_VTX - D_OUT;  // header to the earliest trailer

  input logic clk;
  input logic rst_n;
  input logic raw_start;
  input logic [TAG_W-1:0] raw_tag;
  input logic close_valid;
  input logic [TAG_W-1:0] close_tag;
  input logic [EVENT_ID_W-1:0] close_event_id;
  input logic [BUNCH_ID_W-1:0] close_bunch_id;
  input logic [OUT_DATA_W-1:0] m_axis_tdata;
  input logic [OUT_USER_W-1:0] m_axis_tuser;
  input logic m_axis_tlast;
  input logic m_axis_tvalid;
  input logic m_axis_tready;

  logic header_out;
  logic track_out;
  logic trailer_out;
  logic [TAG_W-1:0] beat_header_tag;
  logic [TAG_W-1:0] beat_trailer_tag;
  logic [CNT8_W-1:0] beat_dropped;
  logic [NTRACKS_W-1:0] beat_tracks;
  logic [NTRACKS_W-1:0] beat_sent;

  assign header_out = m_axis_tvalid && m_axis_tuser == OBEAT_HEADER;
  assign track_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRACK;
  assign trailer_out = m_axis_tvalid && m_axis_tuser == OBEAT_TRAILER &&
      !m_axis_tdata[OTRL_ABORT_BIT];
  assign beat_header_tag = m_axis_tdata[OHDR_TAG_LSB+:TAG_W];
  assign beat_trailer_tag = m_axis_tdata[OTRL_TAG_LSB+:TAG_W];
  assign beat_dropped = m_axis_tdata[OHDR_DROPPED_LSB+:CNT8_W];
  assign beat_tracks = m_axis_tdata[OHDR_NTRACKS_LSB+:NTRACKS_W];
  assign beat_sent = m_axis_tdata[OTRL_NSENT_LSB+:NTRACKS_W];

  // FRAMES
  logic frame_open;
  logic first_header;
  logic [TAG_W-1:0] header_tag;
  logic [NTRACKS_W-1:0] header_tracks;
  logic [NTRACKS_W-1:0] beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      first_header <= 1'b1;
      beats <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      if (header_out) begin
        frame_open <= 1'b1;
        first_header <= 1'b0;
        header_tag <= beat_header_tag;
        header_tracks <= beat_tracks;
        beats <= '0;
      end
      if (track_out) beats <= beats + 1'b1;
      if (m_axis_tuser == OBEAT_TRAILER) frame_open <= 1'b0;
    end
  end

  // DROPPED saturates at 255, and a longer run of drops leaves the tag gap open
  header_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out && beat_dropped != '1 |-> beat_header_tag ==
      (first_header ? TAG_W'(0) : header_tag + 1'b1) + TAG_W'(beat_dropped));
  header_closes_frame :
  assert property (@(posedge clk) disable iff (!rst_n) header_out |-> !frame_open);
  header_track_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> beat_tracks <= NTRACKS_W'(N_TRACK));
  track_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) track_out |-> frame_open);
  trailer_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) trailer_out |-> frame_open);
  trailer_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      trailer_out |-> beat_trailer_tag == header_tag);
  trailer_count :
  assert property (@(posedge clk) disable iff (!rst_n) trailer_out |-> beat_sent == beats);
  trailer_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (m_axis_tuser == OBEAT_TRAILER));

  // EVENT IDS
  // Released events queue in release order. A header first skips the events
  // it counts as dropped, then carries the tag and the reference IDs of the
  // next one. After a saturated count it skips on to the first later event
  // with its tag and IDs.
  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [EVENT_ID_W-1:0] event_id;
    logic [BUNCH_ID_W-1:0] bunch_id;
  } release_t;

  release_t released[$];
  logic ids_ok;

  function automatic logic header_of(release_t entry);
    return entry.tag == beat_header_tag &&
        entry.event_id == m_axis_tdata[OHDR_EVENT_LSB+:EVENT_ID_W] &&
        entry.bunch_id == m_axis_tdata[OHDR_BUNCH_LSB+:BUNCH_ID_W];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released.delete();
      ids_ok <= 1'b1;
    end else begin
      if (header_out && m_axis_tready) begin
        for (int k = 0; k < int'(beat_dropped) && released.size() > 0; k++) begin
          void'(released.pop_front());
        end
        if (beat_dropped == '1) begin
          while (released.size() > 0 && !header_of(released[0])) void'(released.pop_front());
        end
        if (released.size() == 0) begin
          ids_ok <= 1'b0;
        end else begin
          if (!header_of(released[0])) ids_ok <= 1'b0;
          void'(released.pop_front());
        end
      end
      if (close_valid) released.push_back('{close_tag, close_event_id, close_bunch_id});
    end
  end

  header_ids :
  assert property (@(posedge clk) disable iff (!rst_n) ids_ok);

  // ON TIME AND WITHIN THE BOUND
  // While tready has been high since reset, the header of every released
  // event is on the port exactly HEADER_DELAY cycles after its release, its
  // tracks follow without a gap and the trailer counts all of them. The
  // trailer waits for S + D_VTX, VTX_AFTER cycles after the header.
  logic ready_since_reset;
  int since_header;
  logic [HEADER_DELAY:1] release_hist;
  logic [HEADER_DELAY:1][TAG_W-1:0] release_tag_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_since_reset <= 1'b1;
      release_hist <= '0;
      since_header <= VTX_AFTER;
    end else begin
      if (header_out && m_axis_tready) since_header <= 1;
      else if (since_header < VTX_AFTER) since_header <= since_header + 1;
      ready_since_reset <= ready_since_reset && m_axis_tready;
      release_hist <= {release_hist[HEADER_DELAY-1:1], raw_start};
    end
    release_tag_hist <= {release_tag_hist[HEADER_DELAY-1:1], raw_tag};
  end

  header_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_since_reset && release_hist[HEADER_DELAY] |->
      header_out && beat_header_tag == release_tag_hist[HEADER_DELAY]);
  header_only_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_since_reset && header_out |-> release_hist[HEADER_DELAY]);
  frame_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_since_reset && frame_open |-> track_out || trailer_out ||
      (beats == header_tracks && since_header < VTX_AFTER));
  trailer_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_since_reset && frame_open && beats == header_tracks && since_header == VTX_AFTER
      |-> trailer_out);
  trailer_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_since_reset && trailer_out |-> beat_sent == header_tracks);

endmodule

bind mtf_top mtf_formal_event_props u_mtf_formal_event_props (
    .clk           (clk),
    .rst_n         (dp_rst_n),
    .raw_start     (raw_start),
    .raw_tag       (raw_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready)
);
