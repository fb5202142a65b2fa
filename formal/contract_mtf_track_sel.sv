// Event-marker contract of mtf_track_sel: the selection result and the vertex marker at a fixed offset from the fit marker.

module mtf_track_sel_contract #(
    parameter bit UNIT_PROOF = 1'b1  // 1: assume the inputs, assert the outputs
) (
    clk,
    rst_n,
    s_kev_valid,
    s_kev_tag,
    s_kev_flags,
    s_kev_nfit,
    m_sel_valid,
    m_sel_tag,
    m_sel_n_tracks,
    m_sel_flags,
    m_vtx_ev,
    m_vtx_ev_tag,
    m_vtx_ev_n_tracks
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;
  localparam integer RESULT_DELAY = T_SEL_DONE - T_FIT_DEADLINE;
  // markers that can arrive within RESULT_DELAY cycles, the oldest in the last entry
  localparam integer DEPTH = (RESULT_DELAY + EVENT_PERIOD - 1) / EVENT_PERIOD;

  input logic clk;
  input logic rst_n;
  input logic s_kev_valid;
  input logic [TAG_W-1:0] s_kev_tag;
  input logic [EVF_W-1:0] s_kev_flags;
  input logic [NFIT_W-1:0] s_kev_nfit;
  input logic m_sel_valid;
  input logic [TAG_W-1:0] m_sel_tag;
  input logic [NCAND_W-1:0] m_sel_n_tracks;
  input logic [EVF_W-1:0] m_sel_flags;
  input logic m_vtx_ev;
  input logic [TAG_W-1:0] m_vtx_ev_tag;
  input logic [NCAND_W-1:0] m_vtx_ev_n_tracks;

  // LAST MARKERS IN
  logic [DEPTH-1:0] seen_reg;
  logic [AGE_W-1:0] age_reg[DEPTH];
  logic [TAG_W-1:0] tag_reg[DEPTH];
  logic [EVF_W-1:0] flags_reg[DEPTH];
  logic [NFIT_W-1:0] nfit_reg[DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= '0;
      for (int entry = 0; entry < DEPTH; entry++) age_reg[entry] <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (s_kev_valid) begin
          if (entry == 0) begin
            seen_reg[entry] <= 1'b1;
            age_reg[entry] <= AGE_W'(1);
          end else begin
            seen_reg[entry] <= seen_reg[entry-1];
            age_reg[entry] <= age_reg[entry-1] == '1 ? age_reg[entry-1] : age_reg[entry-1] + 1'b1;
          end
        end else if (age_reg[entry] != '1) begin
          age_reg[entry] <= age_reg[entry] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_kev_valid) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        tag_reg[entry] <= entry == 0 ? s_kev_tag : tag_reg[entry-1];
        flags_reg[entry] <= entry == 0 ? s_kev_flags : flags_reg[entry-1];
        nfit_reg[entry] <= entry == 0 ? s_kev_nfit : nfit_reg[entry-1];
      end
    end
  end

  // INPUT PROPERTIES
  logic marker_spacing_ok;
  logic marker_order_ok;
  logic marker_count_ok;

  assign marker_spacing_ok = !(s_kev_valid && seen_reg[0] && age_reg[0] < AGE_W'(EVENT_PERIOD));
  assign marker_order_ok = !s_kev_valid ||
      s_kev_tag == (seen_reg[0] ? tag_reg[0] + 1'b1 : TAG_W'(0));
  assign marker_count_ok = !s_kev_valid || s_kev_nfit <= NFIT_W'(N_FIT);

  // OUTPUT PROPERTIES
  logic result_due;
  logic result_fields;
  logic result_tracks;
  logic vertex_fields;

  always_comb begin
    result_due = 1'b0;
    result_fields = 1'b1;
    result_tracks = 1'b1;
    vertex_fields = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (seen_reg[entry] && age_reg[entry] == AGE_W'(RESULT_DELAY)) begin
        result_due = 1'b1;
        result_fields = m_sel_tag == tag_reg[entry] && m_sel_flags == flags_reg[entry];
        result_tracks = m_sel_n_tracks <= NCAND_W'(N_TRACK) &&
            NFIT_W'(m_sel_n_tracks) <= nfit_reg[entry];
        vertex_fields = m_vtx_ev_tag == tag_reg[entry] && m_vtx_ev_n_tracks == m_sel_n_tracks;
      end
    end
  end

  if (UNIT_PROOF) begin : g_unit
    kev_spacing : assume property (@(posedge clk) disable iff (!rst_n) marker_spacing_ok);
    kev_order : assume property (@(posedge clk) disable iff (!rst_n) marker_order_ok);
    kev_count : assume property (@(posedge clk) disable iff (!rst_n) marker_count_ok);
    sel_on_time : assert property (@(posedge clk) disable iff (!rst_n) m_sel_valid == result_due);
    sel_fields : assert property (@(posedge clk) disable iff (!rst_n) !m_sel_valid || result_fields);
    sel_tracks : assert property (@(posedge clk) disable iff (!rst_n) !m_sel_valid || result_tracks);
    vtx_ev_on_time : assert property (@(posedge clk) disable iff (!rst_n) m_vtx_ev == result_due);
    vtx_ev_fields : assert property (@(posedge clk) disable iff (!rst_n) !m_vtx_ev || vertex_fields);
  end else begin : g_top
    kev_spacing : assert property (@(posedge clk) disable iff (!rst_n) marker_spacing_ok);
    kev_order : assert property (@(posedge clk) disable iff (!rst_n) marker_order_ok);
    kev_count : assert property (@(posedge clk) disable iff (!rst_n) marker_count_ok);
    sel_on_time : assume property (@(posedge clk) disable iff (!rst_n) m_sel_valid == result_due);
    sel_fields : assume property (@(posedge clk) disable iff (!rst_n) !m_sel_valid || result_fields);
    sel_tracks : assume property (@(posedge clk) disable iff (!rst_n) !m_sel_valid || result_tracks);
    vtx_ev_on_time : assume property (@(posedge clk) disable iff (!rst_n) m_vtx_ev == result_due);
    vtx_ev_fields : assume property (@(posedge clk) disable iff (!rst_n) !m_vtx_ev || vertex_fields);
  end

endmodule
