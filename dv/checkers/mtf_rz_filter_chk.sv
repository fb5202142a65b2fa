// Bound assertions for the r-z filter: fixed latency, marker for every event, job contents and tag order.

module mtf_rz_filter_chk (
    clk,
    rst_n,
    s_cl_valid,
    s_cl_tag,
    s_cl_rank,
    s_cl_nstub,
    s_cev_valid,
    s_cev_tag,
    s_cev_flags,
    cfg_z0_win,
    cfg_cot_win,
    cfg_min_layers,
    m_job_valid,
    m_job_data,
    m_job_tag,
    m_jev_valid,
    m_jev_tag,
    m_jev_flags
);

  `include "mtf_defs.vh"

  localparam integer LIST_COUNT_W = NLIST_W / N_LAYER;
  localparam integer JOB_DELAY = T_JEV + 1 - T_LIST_DONE;
  localparam integer MARKER_DELAY = T_JEV - (T_LIST_DONE - 1);
  localparam integer HIST = 64;

  input logic clk;
  input logic rst_n;
  input logic s_cl_valid;
  input logic [TAG_W-1:0] s_cl_tag;
  input logic [RANK_W-1:0] s_cl_rank;
  input logic [NLIST_W-1:0] s_cl_nstub;
  input logic s_cev_valid;
  input logic [TAG_W-1:0] s_cev_tag;
  input logic [EVF_W-1:0] s_cev_flags;
  input logic [WIN16_W-1:0] cfg_z0_win;
  input logic [WIN16_W-1:0] cfg_cot_win;
  input logic [2:0] cfg_min_layers;
  input logic [N_COMB-1:0] m_job_valid;
  input logic [N_COMB*JOB_W-1:0] m_job_data;
  input logic [TAG_W-1:0] m_job_tag;
  input logic m_jev_valid;
  input logic [TAG_W-1:0] m_jev_tag;
  input logic [EVF_W-1:0] m_jev_flags;

  // CYCLES SINCE RESET
  int unsigned age;
  always_ff @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < HIST) age <= age + 1;
  end

  // INPUT
  logic input_counts_ok;
  always_comb begin
    input_counts_ok = 1'b1;
    for (int layer = 0; layer < N_LAYER; layer++) begin
      if (int'(s_cl_nstub[layer*LIST_COUNT_W+:LIST_COUNT_W]) > N_LIST) input_counts_ok = 1'b0;
    end
  end

  a_input_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) s_cl_valid |-> input_counts_ok);
  a_input_marker_apart :
  assert property (@(posedge clk) disable iff (!rst_n) s_cev_valid |-> !s_cl_valid);

  // INPUT HISTORY
  logic [MARKER_DELAY:1] marker_hist;
  logic [TAG_W+EVF_W-1:0] marker_fields_hist[1:MARKER_DELAY];
  logic [JOB_DELAY:1] cand_hist;
  logic [TAG_W+RANK_W-1:0] cand_fields_hist[1:JOB_DELAY];
  always_ff @(posedge clk) begin
    marker_hist <= {marker_hist[MARKER_DELAY-1:1], s_cev_valid};
    marker_fields_hist[1] <= {s_cev_flags, s_cev_tag};
    for (int delay = 2; delay <= MARKER_DELAY; delay++) begin
      marker_fields_hist[delay] <= marker_fields_hist[delay-1];
    end
    cand_hist <= {cand_hist[JOB_DELAY-1:1], s_cl_valid};
    cand_fields_hist[1] <= {s_cl_rank, s_cl_tag};
    for (int delay = 2; delay <= JOB_DELAY; delay++) begin
      cand_fields_hist[delay] <= cand_fields_hist[delay-1];
    end
  end

  // MARKER FOR EVERY EVENT
  a_marker_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (age > MARKER_DELAY) |-> (m_jev_valid == marker_hist[MARKER_DELAY]));
  a_marker_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_jev_valid |-> {m_jev_flags, m_jev_tag} == marker_fields_hist[MARKER_DELAY]);
  a_marker_early :
  assert property (@(posedge clk) disable iff (!rst_n) (age <= MARKER_DELAY) |-> !m_jev_valid);

  // JOB LATENCY
  a_job_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_job_valid != 0) |-> (age > JOB_DELAY) && cand_hist[JOB_DELAY]);
  a_job_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_job_valid != 0) |-> m_job_tag == cand_fields_hist[JOB_DELAY][TAG_W-1:0]);
  a_job_pair :
  assert property (@(posedge clk) disable iff (!rst_n) m_job_valid[1] |-> m_job_valid[0]);

  // JOB CONTENTS
  logic [N_COMB-1:0] job_ok;
  logic [N_COMB*RANK_W-1:0] job_rank;
  always_comb begin
    for (int comb = 0; comb < N_COMB; comb++) begin
      logic [JOB_W-1:0] job;
      logic [FIT_ID_W-1:0] fit_id;
      logic [N_LAYER-1:0] mask;
      logic signed [COT_W-1:0] cot;
      logic signed [Z_W-1:0] z0;
      int layers;
      job = m_job_data[comb*JOB_W+:JOB_W];
      fit_id = job[JB_FIT_ID_LSB+:FIT_ID_W];
      mask = job[JB_MASK_LSB+:N_LAYER];
      cot = job[JB_COT_LSB+:COT_W];
      z0 = job[JB_Z0_LSB+:Z_W];
      layers = $countones(mask);
      job_ok[comb] = (fit_id[0] == comb[0]) && (layers >= 2) && (layers >= cfg_min_layers) &&
          ((cot < 0 ? -int'(cot) : int'(cot)) <= int'(cfg_cot_win)) &&
          ((z0 < 0 ? -int'(z0) : int'(z0)) <= int'(cfg_z0_win));
      for (int layer = 0; layer < N_LAYER; layer++) begin
        if (!mask[layer] && job[JB_STUB_LSB+layer*LSTUB_W+:LSTUB_W] != 0) job_ok[comb] = 1'b0;
      end
      job_rank[comb*RANK_W+:RANK_W] = fit_id[FIT_ID_W-1:1];
    end
  end

  a_job_contents_0 :
  assert property (@(posedge clk) disable iff (!rst_n) m_job_valid[0] |-> job_ok[0]);
  a_job_contents_1 :
  assert property (@(posedge clk) disable iff (!rst_n) m_job_valid[1] |-> job_ok[1]);
  a_job_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_job_valid[0] |-> job_rank[RANK_W-1:0] == cand_fields_hist[JOB_DELAY][TAG_W+:RANK_W]);
  a_job_same_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_job_valid[1] |-> job_rank[RANK_W+:RANK_W] == job_rank[RANK_W-1:0]);
  a_job_distinct_seeds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_job_valid[1] |->
      m_job_data[JB_STUB_LSB+:N_LAYER*LSTUB_W] != m_job_data[JOB_W+JB_STUB_LSB+:N_LAYER*LSTUB_W]);

  // TAG ORDER
  logic [TAG_W-1:0] last_tag_q;
  logic last_tag_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_tag_seen <= 1'b0;
    end else if (m_jev_valid) begin
      last_tag_seen <= 1'b1;
      last_tag_q <= m_jev_tag;
    end
  end

  a_marker_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_jev_valid && last_tag_seen |-> m_jev_tag == last_tag_q + 1'b1);
  a_job_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_job_valid != 0) |-> last_tag_seen && !m_jev_valid && m_job_tag == last_tag_q);

endmodule

bind mtf_rz_filter mtf_rz_filter_chk u_mtf_rz_filter_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_cl_valid    (s_cl_valid),
    .s_cl_tag      (s_cl_tag),
    .s_cl_rank     (s_cl_rank),
    .s_cl_nstub    (s_cl_nstub),
    .s_cev_valid   (s_cev_valid),
    .s_cev_tag     (s_cev_tag),
    .s_cev_flags   (s_cev_flags),
    .cfg_z0_win    (cfg_z0_win),
    .cfg_cot_win   (cfg_cot_win),
    .cfg_min_layers(cfg_min_layers),
    .m_job_valid   (m_job_valid),
    .m_job_data    (m_job_data),
    .m_job_tag     (m_job_tag),
    .m_jev_valid   (m_jev_valid),
    .m_jev_tag     (m_jev_tag),
    .m_jev_flags   (m_jev_flags)
);
