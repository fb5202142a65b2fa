// Formal wrapper for mtf_kf with the update cut: every fit retires once, in order, or is dropped at its deadline.

module kf_retire_prop #(
    parameter bit SCHEDULE_CHECKS = 1'b1,  // markers, retire latency, slot reuse
    parameter bit START_CHECKS = 1'b1,  // tracked jobs to their start
    parameter bit RETIRE_CHECKS = 1'b1  // tracked start to its result
) (
    clk,
    s_job_valid,
    s_job_data,
    s_job_tag,
    s_jev_valid,
    s_jev_tag,
    s_jev_flags,
    cfg_kf_kr,
    cfg_var_phi,
    cfg_var_z,
    cfg_ms,
    pick_first,
    pick_second,
    pick_comb,
    pick_second_comb,
    pick_start,
    pick_start_lane
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 9;
  localparam integer RETIRE = N_ROUND * KF_RING;  // start register to result
  localparam integer KEV_DELAY = T_FIT_DEADLINE - T_JEV;  // marker in to marker out
  localparam integer LAST_RETIRE = KEV_DELAY + RETIRE;  // after the marker
  localparam integer RANK_BITS = FIT_ID_W - 1;

  input logic clk;
  input logic [N_COMB-1:0] s_job_valid;
  input logic [N_COMB*JOB_W-1:0] s_job_data;
  input logic [TAG_W-1:0] s_job_tag;
  input logic s_jev_valid;
  input logic [TAG_W-1:0] s_jev_tag;
  input logic [EVF_W-1:0] s_jev_flags;
  input logic [HT_KR_W-1:0] cfg_kf_kr;
  input logic [N_LAYER*VAR_W-1:0] cfg_var_phi;
  input logic [N_LAYER*VAR_W-1:0] cfg_var_z;
  input logic [N_MS*MS_ENTRY_W-1:0] cfg_ms;
  input logic pick_first;  // tracks the job arriving on pick_comb
  input logic pick_second;
  input logic pick_comb;
  input logic pick_second_comb;
  input logic pick_start;  // tracks the start on pick_start_lane
  input logic pick_start_lane;

  // RESET
  // One reset at power-up. A reset in later cycles would leave the calendar
  // state free in every frame, which the solver cannot carry to the depth
  // needed, so resets in traffic are left to the simulation twins.
  logic init_reg = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_reg <= 1'b0;

  assign rst_n = !init_reg;

  logic [N_COMB-1:0] m_res_valid;
  logic [N_COMB*RES_W-1:0] m_res_data;
  logic [N_COMB*TAG_W-1:0] m_res_tag;
  logic m_kev_valid;
  logic [TAG_W-1:0] m_kev_tag;
  logic [EVF_W-1:0] m_kev_flags;
  logic [NFIT_W-1:0] m_kev_nfit;
  logic [N_COMB-1:0] stat_fit_drop;
  logic stat_sat;

  mtf_kf u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_job_valid  (s_job_valid),
      .s_job_data   (s_job_data),
      .s_job_tag    (s_job_tag),
      .s_jev_valid  (s_jev_valid),
      .s_jev_tag    (s_jev_tag),
      .s_jev_flags  (s_jev_flags),
      .cfg_kf_kr    (cfg_kf_kr),
      .cfg_var_phi  (cfg_var_phi),
      .cfg_var_z    (cfg_var_z),
      .cfg_ms       (cfg_ms),
      .m_res_valid  (m_res_valid),
      .m_res_data   (m_res_data),
      .m_res_tag    (m_res_tag),
      .m_kev_valid  (m_kev_valid),
      .m_kev_tag    (m_kev_tag),
      .m_kev_flags  (m_kev_flags),
      .m_kev_nfit   (m_kev_nfit),
      .stat_fit_drop(stat_fit_drop),
      .stat_sat     (stat_sat)
  );

  // INPUT SCHEDULE
  // Markers are at least a slot apart and carry consecutive tags. The jobs of
  // an event follow its marker, one candidate per cycle in rank order, with
  // fit ID {rank, combination}.
  logic marked_reg;
  logic [AGE_W-1:0] since_marker_reg;
  logic [TAG_W-1:0] marker_tag_reg;
  logic [FIT_ID_W-1:0] job_fit_id[N_COMB];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_reg <= 1'b0;
      since_marker_reg <= '0;
    end else if (s_jev_valid) begin
      marked_reg <= 1'b1;
      since_marker_reg <= AGE_W'(1);
      marker_tag_reg <= s_jev_tag;
    end else if (since_marker_reg != '1) begin
      since_marker_reg <= since_marker_reg + 1'b1;
    end
  end

  always_comb begin
    for (int comb = 0; comb < N_COMB; comb++) begin
      job_fit_id[comb] = s_job_data[comb*JOB_W+JB_FIT_ID_LSB+:FIT_ID_W];
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(s_jev_valid && marked_reg && since_marker_reg < AGE_W'(EVENT_PERIOD)));
      assume (!(s_jev_valid && marked_reg) || s_jev_tag == marker_tag_reg + 1'b1);
      assume (!s_jev_flags[EVF_FIT_DROP_BIT]);
      assume (!s_job_valid[1] || s_job_valid[0]);
      if (s_job_valid != '0) begin
        assume (marked_reg && !s_jev_valid && since_marker_reg <= AGE_W'(N_CAND));
        assume (s_job_tag == marker_tag_reg);
      end
      for (int comb = 0; comb < N_COMB; comb++) begin
        assume (job_fit_id[comb] == {RANK_BITS'(since_marker_reg - 1'b1), comb[0]});
      end
    end
  end

  // MARKERS OUT, EXACTLY ONCE AND IN ORDER
  logic [KEV_DELAY:1] jev_hist_reg;
  logic [  TAG_W-1:0] jev_tag_hist_reg[1:KEV_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jev_hist_reg <= '0;
    end else begin
      jev_hist_reg <= {jev_hist_reg[KEV_DELAY-1:1], s_jev_valid};
    end
    jev_tag_hist_reg[1] <= s_jev_tag;
    for (int age = 2; age <= KEV_DELAY; age++) jev_tag_hist_reg[age] <= jev_tag_hist_reg[age-1];
  end

  if (SCHEDULE_CHECKS) begin : g_marker
    marker_once :
    assert property (@(posedge clk) disable iff (!rst_n) m_kev_valid == jev_hist_reg[KEV_DELAY]);
    marker_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        !m_kev_valid || m_kev_tag == jev_tag_hist_reg[KEV_DELAY]);
  end

  // RETIRE 96 CYCLES AFTER THE START
  // Internal state: st_valid_reg of mtf_kf is the start register of the two engines of a pair.
  logic [N_COMB-1:0] start_now;
  logic [N_COMB-1:0] start_hist_reg[1:RETIRE];

  assign start_now = u_dut.st_valid_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 1; age <= RETIRE; age++) start_hist_reg[age] <= '0;
    end else begin
      start_hist_reg[1] <= start_now;
      for (int age = 2; age <= RETIRE; age++) start_hist_reg[age] <= start_hist_reg[age-1];
    end
  end

  if (SCHEDULE_CHECKS) begin : g_latency
    retire_latency :
    assert property (@(posedge clk) disable iff (!rst_n) m_res_valid == start_hist_reg[RETIRE]);
  end

  // TRACKED JOBS
  // first_* is a job chosen by the solver, second_* a job that arrives after
  // it. A job is issued when the start register of mtf_kf holds its tag and
  // fit ID, which is the cycle its engine starts it.
  logic [TAG_W-1:0] start_tag[N_COMB];
  logic [FIT_ID_W-1:0] start_fit_id[N_COMB];
  logic [FIT_ID_W-1:0] res_fit_id[N_COMB];

  always_comb begin
    for (int comb = 0; comb < N_COMB; comb++) begin
      start_tag[comb] = u_dut.st_meta[comb*KF_META_W+KF_META_W-1-:TAG_W];
      start_fit_id[comb] = u_dut.st_meta[comb*KF_META_W+KF_META_W-TAG_W-1-:FIT_ID_W];
      res_fit_id[comb] = m_res_data[comb*RES_W+TRK_FIT_ID_LSB+:FIT_ID_W];
    end
  end

  logic take_first;
  logic take_second;
  logic first_reg;
  logic second_reg;
  logic [TAG_W-1:0] first_tag_reg;
  logic [TAG_W-1:0] second_tag_reg;
  logic [FIT_ID_W-1:0] first_id_reg;
  logic [FIT_ID_W-1:0] second_id_reg;
  logic [AGE_W-1:0] first_marker_age_reg;  // cycles since its event's marker
  logic first_done_reg;
  logic second_done_reg;
  logic [N_COMB-1:0] first_hit;
  logic [N_COMB-1:0] second_hit;

  assign take_first = pick_first && !first_reg && s_job_valid[pick_comb];
  assign take_second = pick_second && !second_reg && s_job_valid[pick_second_comb] &&
      (first_reg || (take_first && !pick_comb && pick_second_comb));

  always_comb begin
    for (int comb = 0; comb < N_COMB; comb++) begin
      first_hit[comb] = first_reg && start_now[comb] && start_tag[comb] == first_tag_reg &&
          start_fit_id[comb] == first_id_reg;
      second_hit[comb] = second_reg && start_now[comb] && start_tag[comb] == second_tag_reg &&
          start_fit_id[comb] == second_id_reg;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b0;
      second_reg <= 1'b0;
      first_done_reg <= 1'b0;
      second_done_reg <= 1'b0;
    end else begin
      if (take_first) begin
        first_reg <= 1'b1;
        first_tag_reg <= s_job_tag;
        first_id_reg <= job_fit_id[pick_comb];
        first_marker_age_reg <= since_marker_reg + 1'b1;
      end else if (first_reg && first_marker_age_reg != '1) begin
        first_marker_age_reg <= first_marker_age_reg + 1'b1;
      end
      if (take_second) begin
        second_reg <= 1'b1;
        second_tag_reg <= s_job_tag;
        second_id_reg <= job_fit_id[pick_second_comb];
      end
      if (first_hit != '0) first_done_reg <= 1'b1;
      if (second_hit != '0) second_done_reg <= 1'b1;
    end
  end

  // Flags of the first job's event, from its marker on the output
  logic first_kev;
  logic first_kev_seen_reg;
  logic first_kev_drop_reg;

  assign first_kev = first_reg && m_kev_valid && m_kev_tag == first_tag_reg &&
      first_marker_age_reg == AGE_W'(KEV_DELAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_kev_seen_reg <= 1'b0;
      first_kev_drop_reg <= 1'b0;
    end else if (first_kev) begin
      first_kev_seen_reg <= 1'b1;
      first_kev_drop_reg <= m_kev_flags[EVF_FIT_DROP_BIT];
    end
  end

  if (START_CHECKS) begin : g_start
    // ISSUED ONCE
    start_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(first_done_reg && first_hit != '0));
    start_one_lane :
    assert property (@(posedge clk) disable iff (!rst_n) first_hit != '1);

    // ISSUED BY THE DEADLINE, OR DROPPED AND FLAGGED
    // The last start of an event is in the cycle its marker leaves.
    start_by_deadline :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_hit == '0 || first_marker_age_reg <= AGE_W'(KEV_DELAY));
    marker_seen :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(first_reg && first_marker_age_reg == AGE_W'(KEV_DELAY + 1)) || first_kev_seen_reg);
    drop_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(first_reg && first_marker_age_reg == AGE_W'(KEV_DELAY + 1)) || first_done_reg ||
        first_kev_drop_reg);

    // ISSUED IN ORDER
    // The second job arrived after the first, so it starts later, or in the
    // same cycle on the higher lane, or the first was dropped at an earlier
    // deadline.
    logic first_lost;

    assign first_lost = !first_done_reg && first_marker_age_reg > AGE_W'(KEV_DELAY);

    start_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        second_hit == '0 || first_done_reg || (first_hit[0] && second_hit[1]) ||
        (first_lost && second_tag_reg != first_tag_reg));
  end

  // TRACKED START
  // A start chosen by the solver retires RETIRE cycles later on its own lane
  // with its tag and fit ID. With retire_latency, every start retires exactly
  // once and nothing else retires.
  logic start_track_reg;
  logic start_tracked_reg;
  logic start_lane_reg;
  logic [TAG_W-1:0] start_tag_reg;
  logic [FIT_ID_W-1:0] start_id_reg;
  logic [AGE_W-1:0] start_age_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_track_reg <= 1'b0;
      start_tracked_reg <= 1'b0;
      start_age_reg <= '0;
    end else if (pick_start && !start_tracked_reg && start_now[pick_start_lane]) begin
      start_track_reg <= 1'b1;
      start_tracked_reg <= 1'b1;
      start_lane_reg <= pick_start_lane;
      start_tag_reg <= start_tag[pick_start_lane];
      start_id_reg <= start_fit_id[pick_start_lane];
      start_age_reg <= AGE_W'(1);
    end else if (start_track_reg && start_age_reg != '1) begin
      start_age_reg <= start_age_reg + 1'b1;
    end
  end

  if (RETIRE_CHECKS) begin : g_retire
    retire_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(start_track_reg && start_age_reg == AGE_W'(RETIRE)) ||
        (m_res_valid[start_lane_reg] && m_res_tag[start_lane_reg*TAG_W+:TAG_W] == start_tag_reg &&
         res_fit_id[start_lane_reg] == start_id_reg));
  end

  // SLOT REUSE
  // Internal state: a start into a busy ring slot would overwrite a fit in
  // flight, which the retire checks see only 96 cycles later.
  for (genvar engine = 0; engine < N_ENGINE; engine++) begin : g_engine
    logic start;
    logic busy;

    assign start = u_dut.g_engine[engine].u_engine.start;
    assign busy  = u_dut.g_engine[engine].u_engine.busy_reg[u_dut.g_engine[engine].u_engine.ring_slot];

    if (SCHEDULE_CHECKS) begin : g_check
      start_slot_free :
      assert property (@(posedge clk) disable iff (!rst_n) !(start && busy));
    end
  end

endmodule
