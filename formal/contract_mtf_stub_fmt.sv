// Event-marker contract of mtf_stub_fmt: the start marker and its tag pass through L_FMT stages.

module mtf_stub_fmt_contract #(
    parameter integer UNIT_PROOF = 1
) (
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

  localparam integer AGE_W = 8;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_raw_valid;
  input logic s_raw_start;
  input logic [TAG_W-1:0] s_raw_tag;
  input logic [N_LANE-1:0] m_fs_valid;
  input logic m_fs_start;
  input logic [TAG_W-1:0] m_fs_tag;

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // INPUT MARKERS
  logic in_started_reg;
  logic [AGE_W-1:0] in_since_reg;
  logic [TAG_W-1:0] in_tag_reg;  // tag of the latest start
  logic [L_FMT:1] start_hist_reg;  // bit k: a start k cycles ago
  logic [AGE_W-1:0] in_offset;

  assign in_offset = s_raw_start ? '0 : in_since_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_started_reg <= 1'b0;
      in_since_reg <= '0;
      in_tag_reg <= '0;
      start_hist_reg <= '0;
    end else begin
      start_hist_reg <= {start_hist_reg[L_FMT-1:1], s_raw_start};
      if (s_raw_start) begin
        in_started_reg <= 1'b1;
        in_since_reg <= AGE_W'(1);
        in_tag_reg <= s_raw_tag;
      end else if (in_since_reg != '1) begin
        in_since_reg <= in_since_reg + 1'b1;
      end
    end
  end

  logic in_reset_first;
  logic in_spacing;
  logic in_tag_order;
  logic in_tag_held;
  logic in_valid_window;

  assign in_reset_first = !init_reg || !rst_n;
  assign in_spacing = !(s_raw_start && in_started_reg && in_since_reg < AGE_W'(EVENT_PERIOD));
  assign in_tag_order = !s_raw_start ||
      s_raw_tag == (in_started_reg ? in_tag_reg + 1'b1 : TAG_W'(0));
  assign in_tag_held = s_raw_start || !in_started_reg || s_raw_tag == in_tag_reg;
  assign in_valid_window = s_raw_valid == '0 ||
      ((s_raw_start || in_started_reg) && in_offset <= AGE_W'(T_STUB_CLOSE));

  // OUTPUT MARKERS
  logic out_started_reg;
  logic [TAG_W-1:0] out_tag_reg;
  logic [AGE_W-1:0] out_since_reg;
  logic [AGE_W-1:0] out_offset;

  assign out_offset = m_fs_start ? '0 : out_since_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_started_reg <= 1'b0;
      out_tag_reg <= '0;
      out_since_reg <= '0;
    end else if (m_fs_start) begin
      out_started_reg <= 1'b1;
      out_tag_reg <= m_fs_tag;
      out_since_reg <= AGE_W'(1);
    end else if (out_since_reg != '1) begin
      out_since_reg <= out_since_reg + 1'b1;
    end
  end

  logic out_start_delay;
  logic out_spacing;
  logic out_tag_order;
  logic out_tag_held;
  logic out_valid_window;

  assign out_start_delay = m_fs_start == start_hist_reg[L_FMT];
  assign out_spacing = !(m_fs_start && out_started_reg && out_since_reg < AGE_W'(EVENT_PERIOD));
  assign out_tag_order = !m_fs_start ||
      m_fs_tag == (out_started_reg ? out_tag_reg + 1'b1 : TAG_W'(0));
  assign out_tag_held = m_fs_start || !out_started_reg || m_fs_tag == out_tag_reg;
  assign out_valid_window = m_fs_valid == '0 ||
      ((m_fs_start || out_started_reg) && out_offset <= AGE_W'(T_STUB_CLOSE));

  // PROPERTIES
  if (UNIT_PROOF) begin : g_unit
    always_comb begin
      reset_first : assume (in_reset_first);
      if (rst_n) begin
        raw_spacing : assume (in_spacing);
        raw_tag_order : assume (in_tag_order);
        raw_tag_held : assume (in_tag_held);
        raw_valid_window : assume (in_valid_window);
        fs_start_delay : assert (out_start_delay);
        fs_spacing : assert (out_spacing);
        fs_tag_order : assert (out_tag_order);
        fs_tag_held : assert (out_tag_held);
        fs_valid_window : assert (out_valid_window);
      end
    end
  end else begin : g_top
    always_comb begin
      reset_first : assert (in_reset_first);
      if (rst_n) begin
        raw_spacing : assert (in_spacing);
        raw_tag_order : assert (in_tag_order);
        raw_tag_held : assert (in_tag_held);
        raw_valid_window : assert (in_valid_window);
        fs_start_delay : assume (out_start_delay);
        fs_spacing : assume (out_spacing);
        fs_tag_order : assume (out_tag_order);
        fs_tag_held : assume (out_tag_held);
        fs_valid_window : assume (out_valid_window);
      end
    end
  end

endmodule
