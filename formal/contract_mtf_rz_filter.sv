// Event-marker contract of mtf_rz_filter: marker and fit jobs at fixed offsets from the collector marker.

module mtf_rz_filter_contract #(
    parameter bit UNIT_PROOF = 1'b1  // 1: assume the inputs, assert the outputs
) (
    clk,
    rst_n,
    s_cl_valid,
    s_cl_tag,
    s_cl_rank,
    s_cev_valid,
    s_cev_tag,
    s_cev_flags,
    m_job_valid,
    m_job_data,
    m_job_tag,
    m_jev_valid,
    m_jev_tag,
    m_jev_flags
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;
  localparam integer MARKER_DELAY = T_JEV - (T_LIST_DONE - 1);
  localparam integer JOB_DELAY = MARKER_DELAY + 1;  // marker in to the first job

  input logic clk;
  input logic rst_n;
  input logic s_cl_valid;
  input logic [TAG_W-1:0] s_cl_tag;
  input logic [RANK_W-1:0] s_cl_rank;
  input logic s_cev_valid;
  input logic [TAG_W-1:0] s_cev_tag;
  input logic [EVF_W-1:0] s_cev_flags;
  input logic [N_COMB-1:0] m_job_valid;
  input logic [N_COMB*JOB_W-1:0] m_job_data;
  input logic [TAG_W-1:0] m_job_tag;
  input logic m_jev_valid;
  input logic [TAG_W-1:0] m_jev_tag;
  input logic [EVF_W-1:0] m_jev_flags;

  // LAST MARKER IN
  // The stream and the jobs of an event end before the next marker can
  // arrive, so one marker is enough.
  logic last_seen_reg;
  logic [AGE_W-1:0] last_age_reg;
  logic [TAG_W-1:0] last_tag_reg;
  logic [EVF_W-1:0] last_flags_reg;
  logic [NCAND_W-1:0] last_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen_reg <= 1'b0;
      last_age_reg <= '0;
    end else if (s_cev_valid) begin
      last_seen_reg <= 1'b1;
      last_age_reg <= AGE_W'(1);
    end else if (last_age_reg != '1) begin
      last_age_reg <= last_age_reg + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s_cev_valid) begin
      last_tag_reg <= s_cev_tag;
      last_flags_reg <= s_cev_flags;
    end
  end

  assign last_count = last_flags_reg[EVF_NCAND_LSB+:NCAND_W];

  // INPUT PROPERTIES
  logic marker_spacing_ok;
  logic marker_order_ok;
  logic marker_count_ok;
  logic stream_on_time_ok;
  logic stream_fields_ok;

  assign marker_spacing_ok = !(s_cev_valid && last_seen_reg && last_age_reg < AGE_W'(EVENT_PERIOD));
  assign marker_order_ok = !s_cev_valid ||
      s_cev_tag == (last_seen_reg ? last_tag_reg + 1'b1 : TAG_W'(0));
  assign marker_count_ok = !s_cev_valid || s_cev_flags[EVF_NCAND_LSB+:NCAND_W] <= NCAND_W'(N_CAND);
  assign stream_on_time_ok = s_cl_valid == (last_seen_reg && last_age_reg != '0 &&
      last_age_reg <= AGE_W'(last_count));
  assign stream_fields_ok = !s_cl_valid ||
      (s_cl_tag == last_tag_reg && AGE_W'(s_cl_rank) == last_age_reg - 1'b1);

  // OUTPUT PROPERTIES
  logic [AGE_W-1:0] job_rank;
  logic jobs_due;
  logic marker_on_time;
  logic marker_fields;
  logic jobs_on_time;
  logic jobs_fields;

  assign job_rank = last_age_reg - AGE_W'(JOB_DELAY);
  assign jobs_due = last_seen_reg && last_age_reg >= AGE_W'(JOB_DELAY) &&
      job_rank < AGE_W'(last_count);
  assign marker_on_time = m_jev_valid == (last_seen_reg && last_age_reg == AGE_W'(MARKER_DELAY));
  assign marker_fields = !m_jev_valid || (m_jev_tag == last_tag_reg && m_jev_flags == last_flags_reg);
  assign jobs_on_time = m_job_valid == '0 || jobs_due;

  always_comb begin
    jobs_fields = m_job_valid == '0 || m_job_tag == last_tag_reg;
    for (int comb = 0; comb < N_COMB; comb++) begin
      if (m_job_valid[comb] && m_job_data[comb*JOB_W+JB_FIT_ID_LSB+:FIT_ID_W] !=
          {job_rank[RANK_W-1:0], comb[0]}) begin
        jobs_fields = 1'b0;
      end
    end
  end

  if (UNIT_PROOF) begin : g_unit
    cev_spacing : assume property (@(posedge clk) disable iff (!rst_n) marker_spacing_ok);
    cev_order : assume property (@(posedge clk) disable iff (!rst_n) marker_order_ok);
    cev_count : assume property (@(posedge clk) disable iff (!rst_n) marker_count_ok);
    cl_on_time : assume property (@(posedge clk) disable iff (!rst_n) stream_on_time_ok);
    cl_fields : assume property (@(posedge clk) disable iff (!rst_n) stream_fields_ok);
    jev_on_time : assert property (@(posedge clk) disable iff (!rst_n) marker_on_time);
    jev_fields : assert property (@(posedge clk) disable iff (!rst_n) marker_fields);
    job_on_time : assert property (@(posedge clk) disable iff (!rst_n) jobs_on_time);
    job_fields : assert property (@(posedge clk) disable iff (!rst_n) jobs_fields);
  end else begin : g_top
    cev_spacing : assert property (@(posedge clk) disable iff (!rst_n) marker_spacing_ok);
    cev_order : assert property (@(posedge clk) disable iff (!rst_n) marker_order_ok);
    cev_count : assert property (@(posedge clk) disable iff (!rst_n) marker_count_ok);
    cl_on_time : assert property (@(posedge clk) disable iff (!rst_n) stream_on_time_ok);
    cl_fields : assert property (@(posedge clk) disable iff (!rst_n) stream_fields_ok);
    jev_on_time : assume property (@(posedge clk) disable iff (!rst_n) marker_on_time);
    jev_fields : assume property (@(posedge clk) disable iff (!rst_n) marker_fields);
    job_on_time : assume property (@(posedge clk) disable iff (!rst_n) jobs_on_time);
    job_fields : assume property (@(posedge clk) disable iff (!rst_n) jobs_fields);
  end

endmodule
