// Event-marker contract of mtf_kf: the marker to track_sel at a fixed offset, with the fits started.

module mtf_kf_contract #(
    parameter bit UNIT_PROOF = 1'b1  // 1: assume the inputs, assert the outputs
) (
    clk,
    rst_n,
    s_job_valid,
    s_job_tag,
    s_jev_valid,
    s_jev_tag,
    s_jev_flags,
    m_kev_valid,
    m_kev_tag,
    m_kev_flags,
    m_kev_nfit
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;
  localparam integer MARKER_DELAY = T_FIT_DEADLINE - T_JEV;
  localparam integer JOBS_W = NFIT_W + 1;
  localparam [EVF_W-1:0] KEPT_FLAGS = ~(EVF_W'(1) << EVF_FIT_DROP_BIT);

  input logic clk;
  input logic rst_n;
  input logic [N_COMB-1:0] s_job_valid;
  input logic [TAG_W-1:0] s_job_tag;
  input logic s_jev_valid;
  input logic [TAG_W-1:0] s_jev_tag;
  input logic [EVF_W-1:0] s_jev_flags;
  input logic m_kev_valid;
  input logic [TAG_W-1:0] m_kev_tag;
  input logic [EVF_W-1:0] m_kev_flags;
  input logic [NFIT_W-1:0] m_kev_nfit;

  // LAST TWO MARKERS IN
  // The marker out comes later than the next marker in can, so the marker
  // before the last is kept as well, with the jobs counted for each.
  logic [JOBS_W-1:0] arrivals;
  logic last_seen_reg;
  logic [AGE_W-1:0] last_age_reg;
  logic [TAG_W-1:0] last_tag_reg;
  logic [EVF_W-1:0] last_flags_reg;
  logic [JOBS_W-1:0] last_jobs_reg;
  logic early_seen_reg;
  logic [AGE_W-1:0] early_age_reg;
  logic [TAG_W-1:0] early_tag_reg;
  logic [EVF_W-1:0] early_flags_reg;
  logic [JOBS_W-1:0] early_jobs_reg;

  always_comb begin
    arrivals = '0;
    for (int comb = 0; comb < N_COMB; comb++) arrivals = arrivals + JOBS_W'(s_job_valid[comb]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen_reg <= 1'b0;
      last_age_reg <= '0;
      last_jobs_reg <= '0;
      early_seen_reg <= 1'b0;
      early_age_reg <= '0;
      early_jobs_reg <= '0;
    end else begin
      if (s_jev_valid) begin
        last_seen_reg <= 1'b1;
        last_age_reg <= AGE_W'(1);
        last_jobs_reg <= '0;
        early_seen_reg <= last_seen_reg;
        early_age_reg <= last_age_reg == '1 ? last_age_reg : last_age_reg + 1'b1;
        early_jobs_reg <= last_jobs_reg;
      end else begin
        if (last_age_reg != '1) last_age_reg <= last_age_reg + 1'b1;
        if (early_age_reg != '1) early_age_reg <= early_age_reg + 1'b1;
        if (last_jobs_reg <= ~JOBS_W'(N_COMB)) last_jobs_reg <= last_jobs_reg + arrivals;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_jev_valid) begin
      last_tag_reg <= s_jev_tag;
      last_flags_reg <= s_jev_flags;
      early_tag_reg <= last_tag_reg;
      early_flags_reg <= last_flags_reg;
    end
  end

  // INPUT PROPERTIES
  logic marker_spacing_ok;
  logic marker_order_ok;
  logic marker_count_ok;
  logic jobs_on_time_ok;
  logic jobs_tag_ok;

  assign marker_spacing_ok = !(s_jev_valid && last_seen_reg && last_age_reg < AGE_W'(EVENT_PERIOD));
  assign marker_order_ok = !s_jev_valid ||
      s_jev_tag == (last_seen_reg ? last_tag_reg + 1'b1 : TAG_W'(0));
  assign marker_count_ok = !s_jev_valid || s_jev_flags[EVF_NCAND_LSB+:NCAND_W] <= NCAND_W'(N_CAND);
  assign jobs_on_time_ok = s_job_valid == '0 || (!s_jev_valid && last_seen_reg &&
      last_age_reg != '0 && last_age_reg <= AGE_W'(last_flags_reg[EVF_NCAND_LSB+:NCAND_W]));
  assign jobs_tag_ok = s_job_valid == '0 || s_job_tag == last_tag_reg;

  // OUTPUT PROPERTIES
  logic last_due;
  logic early_due;
  logic marker_on_time;
  logic marker_fields;
  logic marker_fits;

  assign last_due = last_seen_reg && last_age_reg == AGE_W'(MARKER_DELAY);
  assign early_due = early_seen_reg && early_age_reg == AGE_W'(MARKER_DELAY);
  assign marker_on_time = m_kev_valid == (last_due || early_due);
  assign marker_fields = !m_kev_valid || (last_due ?
      m_kev_tag == last_tag_reg && (m_kev_flags & KEPT_FLAGS) == (last_flags_reg & KEPT_FLAGS) :
      m_kev_tag == early_tag_reg && (m_kev_flags & KEPT_FLAGS) == (early_flags_reg & KEPT_FLAGS));
  assign marker_fits = !m_kev_valid ||
      JOBS_W'(m_kev_nfit) <= (last_due ? last_jobs_reg : early_jobs_reg);

  if (UNIT_PROOF) begin : g_unit
    jev_spacing : assume property (@(posedge clk) disable iff (!rst_n) marker_spacing_ok);
    jev_order : assume property (@(posedge clk) disable iff (!rst_n) marker_order_ok);
    jev_count : assume property (@(posedge clk) disable iff (!rst_n) marker_count_ok);
    job_on_time : assume property (@(posedge clk) disable iff (!rst_n) jobs_on_time_ok);
    job_tag : assume property (@(posedge clk) disable iff (!rst_n) jobs_tag_ok);
    kev_on_time : assert property (@(posedge clk) disable iff (!rst_n) marker_on_time);
    kev_fields : assert property (@(posedge clk) disable iff (!rst_n) marker_fields);
    kev_fits : assert property (@(posedge clk) disable iff (!rst_n) marker_fits);
  end else begin : g_top
    jev_spacing : assert property (@(posedge clk) disable iff (!rst_n) marker_spacing_ok);
    jev_order : assert property (@(posedge clk) disable iff (!rst_n) marker_order_ok);
    jev_count : assert property (@(posedge clk) disable iff (!rst_n) marker_count_ok);
    job_on_time : assert property (@(posedge clk) disable iff (!rst_n) jobs_on_time_ok);
    job_tag : assert property (@(posedge clk) disable iff (!rst_n) jobs_tag_ok);
    kev_on_time : assume property (@(posedge clk) disable iff (!rst_n) marker_on_time);
    kev_fields : assume property (@(posedge clk) disable iff (!rst_n) marker_fields);
    kev_fits : assume property (@(posedge clk) disable iff (!rst_n) marker_fits);
  end

endmodule
