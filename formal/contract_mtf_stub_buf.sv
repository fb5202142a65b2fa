// Event-marker contract of mtf_stub_buf: good mask, record and replay at fixed offsets from the start.

module mtf_stub_buf_contract #(
    parameter integer UNIT_PROOF = 1
) (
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

  localparam integer AGE_W = 8;
  localparam integer HIST = T_REPLAY + N_STUB;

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

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // INPUT MARKERS
  logic in_started_reg;
  logic [AGE_W-1:0] in_since_reg;
  logic [TAG_W-1:0] in_tag_reg;
  logic [HIST:1] start_hist_reg;  // bit k: a start k cycles ago
  logic [HIST:1][TAG_W-1:0] tag_hist_reg;
  logic [AGE_W-1:0] in_offset;
  logic [EVENT_ID_W-1:0] close_event_reg;
  logic [BUNCH_ID_W-1:0] close_bunch_reg;

  assign in_offset = s_fs_start ? '0 : in_since_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_started_reg <= 1'b0;
      in_since_reg <= '0;
      in_tag_reg <= '0;
      start_hist_reg <= '0;
    end else begin
      start_hist_reg <= {start_hist_reg[HIST-1:1], s_fs_start};
      if (s_fs_start) begin
        in_started_reg <= 1'b1;
        in_since_reg <= AGE_W'(1);
        in_tag_reg <= s_fs_tag;
      end else if (in_since_reg != '1) begin
        in_since_reg <= in_since_reg + 1'b1;
      end
    end
    tag_hist_reg <= {tag_hist_reg[HIST-1:1], s_fs_tag};
    if (close_valid) begin
      close_event_reg <= close_event_id;
      close_bunch_reg <= close_bunch_id;
    end
  end

  logic in_reset_first;
  logic in_spacing;
  logic in_tag_order;
  logic in_valid_window;
  logic in_close_time;
  logic in_close_tag;

  assign in_reset_first = !init_reg || !rst_n;
  assign in_spacing = !(s_fs_start && in_started_reg && in_since_reg < AGE_W'(EVENT_PERIOD));
  assign in_tag_order = !s_fs_start ||
      s_fs_tag == (in_started_reg ? in_tag_reg + 1'b1 : TAG_W'(0));
  assign in_valid_window = s_fs_valid == '0 ||
      ((s_fs_start || in_started_reg) && in_offset <= AGE_W'(T_STUB_CLOSE));
  assign in_close_time = close_valid == start_hist_reg[T_CLOSE-1];
  assign in_close_tag = !close_valid || close_tag == in_tag_reg;

  // OUTPUT MARKERS
  // The record and the replay leave after the next start may have come, so
  // their tags are checked against the tag history and against their own
  // order.
  logic rec_started_reg;
  logic [TAG_W-1:0] rec_tag_reg;
  logic rp_started_reg;
  logic [TAG_W-1:0] rp_tag_reg;
  logic [AGE_W-1:0] rp_since_reg;
  logic [AGE_W-1:0] rp_offset;

  assign rp_offset = m_rp_start ? '0 : rp_since_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_started_reg <= 1'b0;
      rec_tag_reg <= '0;
      rp_started_reg <= 1'b0;
      rp_tag_reg <= '0;
      rp_since_reg <= '0;
    end else begin
      if (m_rec_valid) begin
        rec_started_reg <= 1'b1;
        rec_tag_reg <= m_rec_tag;
      end
      if (m_rp_start) begin
        rp_started_reg <= 1'b1;
        rp_tag_reg <= m_rp_tag;
        rp_since_reg <= AGE_W'(1);
      end else if (rp_since_reg != '1) begin
        rp_since_reg <= rp_since_reg + 1'b1;
      end
    end
  end

  logic out_good_time;
  logic out_good_tag;
  logic out_rec_time;
  logic out_rec_tag;
  logic out_rec_order;
  logic out_rec_ids;
  logic out_rp_time;
  logic out_rp_tag;
  logic out_rp_order;
  logic out_rp_window;
  logic out_rp_slot;

  assign out_good_time = m_good_valid == start_hist_reg[T_CLOSE];
  assign out_good_tag = !m_good_valid || m_good_tag == in_tag_reg;
  assign out_rec_time = m_rec_valid == start_hist_reg[T_RECORD];
  assign out_rec_tag = !m_rec_valid || m_rec_tag == tag_hist_reg[T_RECORD];
  assign out_rec_order = !m_rec_valid ||
      m_rec_tag == (rec_started_reg ? rec_tag_reg + 1'b1 : TAG_W'(0));
  assign out_rec_ids = !m_rec_valid ||
      (m_rec_event_id == close_event_reg && m_rec_bunch_id == close_bunch_reg);
  assign out_rp_time = m_rp_start == start_hist_reg[T_REPLAY];
  assign out_rp_tag = !m_rp_start || m_rp_tag == tag_hist_reg[T_REPLAY];
  assign out_rp_order = !m_rp_start ||
      m_rp_tag == (rp_started_reg ? rp_tag_reg + 1'b1 : TAG_W'(0));
  assign out_rp_window = m_rp_valid == '0 ||
      ((m_rp_start || rp_started_reg) && rp_offset < AGE_W'(N_STUB));
  assign out_rp_slot = !((m_rp_start || rp_started_reg) && rp_offset < AGE_W'(N_STUB)) ||
      m_rp_slot == rp_offset[SLOT_W-1:0];

  // PROPERTIES
  if (UNIT_PROOF) begin : g_unit
    always_comb begin
      reset_first : assume (in_reset_first);
      if (rst_n) begin
        fs_spacing : assume (in_spacing);
        fs_tag_order : assume (in_tag_order);
        fs_valid_window : assume (in_valid_window);
        close_time : assume (in_close_time);
        close_tag_match : assume (in_close_tag);
        good_time : assert (out_good_time);
        good_tag : assert (out_good_tag);
        rec_time : assert (out_rec_time);
        rec_tag : assert (out_rec_tag);
        rec_tag_order : assert (out_rec_order);
        rec_ids : assert (out_rec_ids);
        rp_time : assert (out_rp_time);
        rp_tag : assert (out_rp_tag);
        rp_tag_order : assert (out_rp_order);
        rp_window : assert (out_rp_window);
        rp_slot : assert (out_rp_slot);
      end
    end
  end else begin : g_top
    always_comb begin
      reset_first : assert (in_reset_first);
      if (rst_n) begin
        fs_spacing : assert (in_spacing);
        fs_tag_order : assert (in_tag_order);
        fs_valid_window : assert (in_valid_window);
        close_time : assert (in_close_time);
        close_tag_match : assert (in_close_tag);
        good_time : assume (out_good_time);
        good_tag : assume (out_good_tag);
        rec_time : assume (out_rec_time);
        rec_tag : assume (out_rec_tag);
        rec_tag_order : assume (out_rec_order);
        rec_ids : assume (out_rec_ids);
        rp_time : assume (out_rp_time);
        rp_tag : assume (out_rp_tag);
        rp_tag_order : assume (out_rp_order);
        rp_window : assume (out_rp_window);
        rp_slot : assume (out_rp_slot);
      end
    end
  end

endmodule
