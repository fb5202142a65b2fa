// Event-marker contract of mtf_z0_hist: one vertex record per marker at a fixed offset.

module mtf_z0_hist_contract #(
    parameter bit UNIT_PROOF = 1'b1  // 1: assume the inputs, assert the outputs
) (
    clk,
    rst_n,
    s_vtx_ev,
    s_vtx_ev_tag,
    s_vtx_ev_n_tracks,
    m_vtx_valid,
    m_vtx_tag,
    m_vtx_found,
    m_vtx_z0,
    m_vtx_mask
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;
  localparam integer RESULT_DELAY = T_VTX_DONE - T_VTX_EV;
  // markers that can arrive within RESULT_DELAY cycles, the oldest in the last entry
  localparam integer DEPTH = (RESULT_DELAY + EVENT_PERIOD - 1) / EVENT_PERIOD;

  input logic clk;
  input logic rst_n;
  input logic s_vtx_ev;
  input logic [TAG_W-1:0] s_vtx_ev_tag;
  input logic [NCAND_W-1:0] s_vtx_ev_n_tracks;
  input logic m_vtx_valid;
  input logic [TAG_W-1:0] m_vtx_tag;
  input logic m_vtx_found;
  input logic [VTX_Z0_W-1:0] m_vtx_z0;
  input logic [N_TRACK-1:0] m_vtx_mask;

  // LAST MARKERS IN
  logic [DEPTH-1:0] seen_reg;
  logic [AGE_W-1:0] age_reg[DEPTH];
  logic [TAG_W-1:0] tag_reg[DEPTH];
  logic [NCAND_W-1:0] n_tracks_reg[DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= '0;
      for (int entry = 0; entry < DEPTH; entry++) age_reg[entry] <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (s_vtx_ev) begin
          if (entry == 0) begin
            seen_reg[entry] <= 1'b1;
            age_reg[entry]  <= AGE_W'(1);
          end else begin
            seen_reg[entry] <= seen_reg[entry-1];
            age_reg[entry]  <= age_reg[entry-1] == '1 ? age_reg[entry-1] : age_reg[entry-1] + 1'b1;
          end
        end else if (age_reg[entry] != '1) begin
          age_reg[entry] <= age_reg[entry] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_vtx_ev) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        tag_reg[entry] <= entry == 0 ? s_vtx_ev_tag : tag_reg[entry-1];
        n_tracks_reg[entry] <= entry == 0 ? s_vtx_ev_n_tracks : n_tracks_reg[entry-1];
      end
    end
  end

  // INPUT PROPERTIES
  logic marker_spacing_ok;
  logic marker_order_ok;
  logic marker_count_ok;

  assign marker_spacing_ok = !(s_vtx_ev && seen_reg[0] && age_reg[0] < AGE_W'(EVENT_PERIOD));
  assign marker_order_ok = !s_vtx_ev ||
      s_vtx_ev_tag == (seen_reg[0] ? tag_reg[0] + 1'b1 : TAG_W'(0));
  assign marker_count_ok = !s_vtx_ev || s_vtx_ev_n_tracks <= NCAND_W'(N_TRACK);

  // OUTPUT PROPERTIES
  // Mask bits past the event's track count are clear, and a record without
  // a vertex has a zero z0 and mask.
  logic result_due;
  logic result_fields;
  logic result_mask;

  always_comb begin
    result_due = 1'b0;
    result_fields = 1'b1;
    result_mask = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (seen_reg[entry] && age_reg[entry] == AGE_W'(RESULT_DELAY)) begin
        result_due = 1'b1;
        result_fields = m_vtx_tag == tag_reg[entry];
        result_mask = (32'(m_vtx_mask) >> n_tracks_reg[entry]) == 32'd0 &&
            (m_vtx_found || (m_vtx_z0 == '0 && m_vtx_mask == '0));
      end
    end
  end

  if (UNIT_PROOF) begin : g_unit
    vtx_ev_spacing :
    assume property (@(posedge clk) disable iff (!rst_n) marker_spacing_ok);
    vtx_ev_order :
    assume property (@(posedge clk) disable iff (!rst_n) marker_order_ok);
    vtx_ev_count :
    assume property (@(posedge clk) disable iff (!rst_n) marker_count_ok);
    vtx_on_time :
    assert property (@(posedge clk) disable iff (!rst_n) m_vtx_valid == result_due);
    vtx_fields :
    assert property (@(posedge clk) disable iff (!rst_n) !m_vtx_valid || result_fields);
    vtx_mask :
    assert property (@(posedge clk) disable iff (!rst_n) !m_vtx_valid || result_mask);
  end else begin : g_top
    vtx_ev_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) marker_spacing_ok);
    vtx_ev_order :
    assert property (@(posedge clk) disable iff (!rst_n) marker_order_ok);
    vtx_ev_count :
    assert property (@(posedge clk) disable iff (!rst_n) marker_count_ok);
    vtx_on_time :
    assume property (@(posedge clk) disable iff (!rst_n) m_vtx_valid == result_due);
    vtx_fields :
    assume property (@(posedge clk) disable iff (!rst_n) !m_vtx_valid || result_fields);
    vtx_mask :
    assume property (@(posedge clk) disable iff (!rst_n) !m_vtx_valid || result_mask);
  end

endmodule
