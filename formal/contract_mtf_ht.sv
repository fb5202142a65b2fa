// Event-marker contract of mtf_ht: one candidate set per event at S_F + T_CAND_READY, in tag order.

module mtf_ht_contract #(
    parameter integer UNIT_PROOF = 1
) (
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

  localparam integer AGE_W = 8;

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

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // INPUT MARKERS
  logic in_started_reg;
  logic [AGE_W-1:0] in_since_reg;
  logic [TAG_W-1:0] in_tag_reg;
  logic [T_CAND_READY:1] start_hist_reg;  // bit k: a start k cycles ago
  logic [T_CAND_READY:1][TAG_W-1:0] tag_hist_reg;
  logic [AGE_W-1:0] in_offset;

  assign in_offset = s_fs_start ? '0 : in_since_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_started_reg <= 1'b0;
      in_since_reg <= '0;
      in_tag_reg <= '0;
      start_hist_reg <= '0;
    end else begin
      start_hist_reg <= {start_hist_reg[T_CAND_READY-1:1], s_fs_start};
      if (s_fs_start) begin
        in_started_reg <= 1'b1;
        in_since_reg <= AGE_W'(1);
        in_tag_reg <= s_fs_tag;
      end else if (in_since_reg != '1) begin
        in_since_reg <= in_since_reg + 1'b1;
      end
    end
    tag_hist_reg <= {tag_hist_reg[T_CAND_READY-1:1], s_fs_tag};
  end

  logic in_reset_first;
  logic in_spacing;
  logic in_tag_order;
  logic in_valid_window;
  logic in_good_time;
  logic in_good_tag;

  assign in_reset_first = !init_reg || !rst_n;
  assign in_spacing = !(s_fs_start && in_started_reg && in_since_reg < AGE_W'(EVENT_PERIOD));
  assign in_tag_order = !s_fs_start ||
      s_fs_tag == (in_started_reg ? in_tag_reg + 1'b1 : TAG_W'(0));
  assign in_valid_window = s_fs_valid == '0 ||
      ((s_fs_start || in_started_reg) && in_offset <= AGE_W'(T_STUB_CLOSE));
  assign in_good_time = s_good_valid == start_hist_reg[T_CLOSE];
  assign in_good_tag = !s_good_valid || s_good_tag == in_tag_reg;

  // OUTPUT MARKERS
  logic out_started_reg;
  logic [TAG_W-1:0] out_tag_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_started_reg <= 1'b0;
      out_tag_reg <= '0;
    end else if (m_cand_valid) begin
      out_started_reg <= 1'b1;
      out_tag_reg <= m_cand_tag;
    end
  end

  logic out_time;
  logic out_tag;
  logic out_tag_order;
  logic out_count;

  assign out_time = m_cand_valid == start_hist_reg[T_CAND_READY];
  assign out_tag = !m_cand_valid || m_cand_tag == tag_hist_reg[T_CAND_READY];
  assign out_tag_order = !m_cand_valid ||
      m_cand_tag == (out_started_reg ? out_tag_reg + 1'b1 : TAG_W'(0));
  assign out_count = !m_cand_valid || (m_cand_count <= NCAND_W'(N_CAND) &&
                                       (!m_cand_ovf || m_cand_count == NCAND_W'(N_CAND)));

  // PROPERTIES
  if (UNIT_PROOF) begin : g_unit
    always_comb begin
      reset_first : assume (in_reset_first);
      if (rst_n) begin
        fs_spacing : assume (in_spacing);
        fs_tag_order : assume (in_tag_order);
        fs_valid_window : assume (in_valid_window);
        good_time : assume (in_good_time);
        good_tag : assume (in_good_tag);
        cand_time : assert (out_time);
        cand_tag : assert (out_tag);
        cand_tag_order : assert (out_tag_order);
        cand_count : assert (out_count);
      end
    end
  end else begin : g_top
    always_comb begin
      reset_first : assert (in_reset_first);
      if (rst_n) begin
        fs_spacing : assert (in_spacing);
        fs_tag_order : assert (in_tag_order);
        fs_valid_window : assert (in_valid_window);
        good_time : assert (in_good_time);
        good_tag : assert (in_good_tag);
        cand_time : assume (out_time);
        cand_tag : assume (out_tag);
        cand_tag_order : assume (out_tag_order);
        cand_count : assume (out_count);
      end
    end
  end

endmodule
