// Event-marker contract of mtf_stub_collect: list stream and marker at fixed offsets from the candidate set.

module mtf_stub_collect_contract #(
    parameter bit UNIT_PROOF = 1'b1  // 1: assume the inputs, assert the outputs
) (
    clk,
    rst_n,
    s_cand_valid,
    s_cand_tag,
    s_cand_count,
    s_cand_ovf,
    s_rp_start,
    s_rp_tag,
    m_cl_valid,
    m_cl_tag,
    m_cl_rank,
    m_cev_valid,
    m_cev_tag,
    m_cev_flags
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;
  localparam integer REPLAY_DELAY = T_REPLAY - T_CAND_READY;
  localparam integer MARKER_DELAY = T_LIST_DONE - 1 - T_CAND_READY;
  localparam integer STREAM_DELAY = T_LIST_DONE - T_CAND_READY;
  localparam integer FIT_DROP_W = EVF_W - EVF_FIT_DROP_BIT;

  input logic clk;
  input logic rst_n;
  input logic s_cand_valid;
  input logic [TAG_W-1:0] s_cand_tag;
  input logic [NCAND_W-1:0] s_cand_count;
  input logic s_cand_ovf;
  input logic s_rp_start;
  input logic [TAG_W-1:0] s_rp_tag;
  input logic m_cl_valid;
  input logic [TAG_W-1:0] m_cl_tag;
  input logic [RANK_W-1:0] m_cl_rank;
  input logic m_cev_valid;
  input logic [TAG_W-1:0] m_cev_tag;
  input logic [EVF_W-1:0] m_cev_flags;

  // LAST TWO CANDIDATE SETS
  // Age 1 is the cycle after the set. The stream of one event can still run
  // when the next set arrives, so the set before the last is kept as well.
  logic last_seen_reg;
  logic [AGE_W-1:0] last_age_reg;
  logic [TAG_W-1:0] last_tag_reg;
  logic [NCAND_W-1:0] last_count_reg;
  logic last_ovf_reg;
  logic early_seen_reg;
  logic [AGE_W-1:0] early_age_reg;
  logic [TAG_W-1:0] early_tag_reg;
  logic [NCAND_W-1:0] early_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen_reg <= 1'b0;
      last_age_reg <= '0;
      early_seen_reg <= 1'b0;
      early_age_reg <= '0;
    end else begin
      if (s_cand_valid) begin
        last_seen_reg <= 1'b1;
        last_age_reg <= AGE_W'(1);
        early_seen_reg <= last_seen_reg;
        early_age_reg <= last_age_reg == '1 ? last_age_reg : last_age_reg + 1'b1;
      end else begin
        if (last_age_reg != '1) last_age_reg <= last_age_reg + 1'b1;
        if (early_age_reg != '1) early_age_reg <= early_age_reg + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_cand_valid) begin
      last_tag_reg <= s_cand_tag;
      last_count_reg <= s_cand_count;
      last_ovf_reg <= s_cand_ovf;
      early_tag_reg <= last_tag_reg;
      early_count_reg <= last_count_reg;
    end
  end

  // EXPECTED OUTPUTS
  logic last_streams;
  logic early_streams;
  logic [AGE_W-1:0] last_rank;
  logic [AGE_W-1:0] early_rank;

  assign last_rank = last_age_reg - AGE_W'(STREAM_DELAY);
  assign early_rank = early_age_reg - AGE_W'(STREAM_DELAY);
  assign last_streams = last_seen_reg && last_age_reg >= AGE_W'(STREAM_DELAY) &&
      last_rank < AGE_W'(last_count_reg);
  assign early_streams = early_seen_reg && early_age_reg >= AGE_W'(STREAM_DELAY) &&
      early_rank < AGE_W'(early_count_reg);

  // INPUT PROPERTIES
  logic cand_spacing_ok;
  logic cand_order_ok;
  logic cand_count_ok;
  logic replay_start_ok;
  logic replay_tag_ok;

  assign cand_spacing_ok = !(s_cand_valid && last_seen_reg && last_age_reg < AGE_W'(EVENT_PERIOD));
  assign cand_order_ok = !s_cand_valid ||
      s_cand_tag == (last_seen_reg ? last_tag_reg + 1'b1 : TAG_W'(0));
  assign cand_count_ok = !s_cand_valid || (s_cand_count <= NCAND_W'(N_CAND) &&
      (!s_cand_ovf || s_cand_count == NCAND_W'(N_CAND)));
  assign replay_start_ok = s_rp_start == (last_seen_reg && last_age_reg == AGE_W'(REPLAY_DELAY));
  assign replay_tag_ok = !s_rp_start || s_rp_tag == last_tag_reg;

  // OUTPUT PROPERTIES
  logic marker_on_time;
  logic marker_fields;
  logic stream_on_time;
  logic stream_fields;

  assign marker_on_time = m_cev_valid == (last_seen_reg && last_age_reg == AGE_W'(MARKER_DELAY));
  assign marker_fields = !m_cev_valid || (m_cev_tag == last_tag_reg &&
      m_cev_flags[EVF_NCAND_LSB+:NCAND_W] == last_count_reg &&
      m_cev_flags[EVF_CAND_OVF_BIT] == last_ovf_reg &&
      m_cev_flags[EVF_FIT_DROP_BIT+:FIT_DROP_W] == '0);
  assign stream_on_time = m_cl_valid == (last_streams || early_streams);
  assign stream_fields = !m_cl_valid || (last_streams ?
      m_cl_tag == last_tag_reg && AGE_W'(m_cl_rank) == last_rank :
      m_cl_tag == early_tag_reg && AGE_W'(m_cl_rank) == early_rank);

  if (UNIT_PROOF) begin : g_unit
    cand_spacing : assume property (@(posedge clk) disable iff (!rst_n) cand_spacing_ok);
    cand_order : assume property (@(posedge clk) disable iff (!rst_n) cand_order_ok);
    cand_count : assume property (@(posedge clk) disable iff (!rst_n) cand_count_ok);
    replay_start : assume property (@(posedge clk) disable iff (!rst_n) replay_start_ok);
    replay_tag : assume property (@(posedge clk) disable iff (!rst_n) replay_tag_ok);
    cev_on_time : assert property (@(posedge clk) disable iff (!rst_n) marker_on_time);
    cev_fields : assert property (@(posedge clk) disable iff (!rst_n) marker_fields);
    cl_on_time : assert property (@(posedge clk) disable iff (!rst_n) stream_on_time);
    cl_fields : assert property (@(posedge clk) disable iff (!rst_n) stream_fields);
  end else begin : g_top
    cand_spacing : assert property (@(posedge clk) disable iff (!rst_n) cand_spacing_ok);
    cand_order : assert property (@(posedge clk) disable iff (!rst_n) cand_order_ok);
    cand_count : assert property (@(posedge clk) disable iff (!rst_n) cand_count_ok);
    replay_start : assert property (@(posedge clk) disable iff (!rst_n) replay_start_ok);
    replay_tag : assert property (@(posedge clk) disable iff (!rst_n) replay_tag_ok);
    cev_on_time : assume property (@(posedge clk) disable iff (!rst_n) marker_on_time);
    cev_fields : assume property (@(posedge clk) disable iff (!rst_n) marker_fields);
    cl_on_time : assume property (@(posedge clk) disable iff (!rst_n) stream_on_time);
    cl_fields : assume property (@(posedge clk) disable iff (!rst_n) stream_fields);
  end

endmodule
