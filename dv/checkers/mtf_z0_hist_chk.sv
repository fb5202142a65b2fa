// Bound assertions of mtf_z0_hist: track handshake, record timing, histogram clear and peak key.

module mtf_z0_hist_chk (
    input logic clk,
    input logic rst_n,
    input logic s_vtx_ev,
    input logic [3:0] s_vtx_ev_tag,
    input logic [4:0] s_vtx_ev_n_tracks,
    input logic [1:0] s_vtx_trk_valid,
    input logic [79:0] s_vtx_trk,
    input logic [3:0] cfg_vtx_bin_shift,
    input logic [2:0] cfg_vtx_min_layers,
    input logic [12:0] cfg_vtx_min_sum,
    input logic m_vtx_valid,
    input logic [3:0] m_vtx_tag,
    input logic m_vtx_found,
    input logic [12:0] m_vtx_sum,
    // internal
    input logic [1:0] in_valid,
    input logic [79:0] in_trk,
    input logic [128*13-1:0] hist,
    input logic [128*13-1:0] window,
    input logic [12:0] peak_sum,
    input logic [6:0] peak_bin
);

  `include "mtf_defs.vh"

  localparam integer RECORD_AT = T_VTX_DONE - T_VTX_EV;
  localparam integer FILL_CYCLES = N_TRACK / 2;
  localparam integer FIRST_ADD = 3;  // marker to the first bin add
  localparam integer READ_AT = RECORD_AT - VTX_BIN_W - 3;  // marker to the peak tree's read
  localparam integer PEAK_AT = READ_AT + VTX_BIN_W;

  // CYCLES SINCE THE LAST MARKER
  int unsigned cycle;
  int unsigned since;
  logic have_ev;
  logic [NCAND_W-1:0] ev_n_tracks;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle   <= 0;
      have_ev <= 1'b0;
      since   <= 0;
    end else begin
      cycle <= cycle + 1;
      if (s_vtx_ev) begin
        have_ev <= 1'b1;
        since <= 1;
        ev_n_tracks <= s_vtx_ev_n_tracks;
      end else if (since < 1000) begin
        since <= since + 1;
      end
    end
  end

  wire in_fill = have_ev && !s_vtx_ev && since >= 1 && since <= FILL_CYCLES;
  wire [NCAND_W-1:0] pair_index = NCAND_W'(2 * (since - 1));

  // INPUT HANDSHAKE
  a_ev_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_vtx_ev |-> int'(s_vtx_ev_n_tracks) <= N_TRACK);
  a_ev_config :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_vtx_ev |-> int'(cfg_vtx_bin_shift) >= VTX_SHIFT_MIN
        && int'(cfg_vtx_bin_shift) <= VTX_SHIFT_MAX
        && int'(cfg_vtx_min_layers) >= 2 && int'(cfg_vtx_min_layers) <= N_LAYER
        && int'(cfg_vtx_min_sum) >= 1 && int'(cfg_vtx_min_sum) <= VTX_SUM_MAX);
  a_trk_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !in_fill |-> s_vtx_trk_valid == 2'b00);

  always @(posedge clk) begin
    if (rst_n && in_fill) begin
      for (int lane = 0; lane < 2; lane++) begin
        logic [NCAND_W-1:0] index;
        index = pair_index + NCAND_W'(lane);
        a_trk_valid_by_index :
        assert (s_vtx_trk_valid[lane] == (index < ev_n_tracks))
        else
          $error(
              "lane %0d valid %0d for track %0d of %0d",
              lane,
              s_vtx_trk_valid[lane],
              index,
              ev_n_tracks
          );
        if (s_vtx_trk_valid[lane]) begin
          a_trk_index :
          assert (s_vtx_trk[lane*VT_W+VT_INDEX_LSB+:NCAND_W] == index)
          else
            $error(
                "track %0d carries index %0d", index, s_vtx_trk[lane*VT_W+VT_INDEX_LSB+:NCAND_W]
            );
        end else begin
          a_trk_zero : assert (s_vtx_trk[lane*VT_W+:VT_W] == '0);
        end
      end
    end
  end

  // RECORD TIMING
  // One record per marker not cut by a reset, RECORD_AT cycles after it,
  // with the marker's tag
  int unsigned due_cycle[$];
  logic [TAG_W-1:0] due_tag[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      due_cycle.delete();
      due_tag.delete();
    end else begin
      if (s_vtx_ev) begin
        due_cycle.push_back(cycle + RECORD_AT);
        due_tag.push_back(s_vtx_ev_tag);
      end
      if (m_vtx_valid) begin
        a_record_expected : assert (due_cycle.size() > 0 && due_cycle[0] == cycle);
        if (due_cycle.size() > 0) begin
          a_record_tag : assert (m_vtx_tag == due_tag[0]);
        end
      end else begin
        a_record_missing : assert (due_cycle.size() == 0 || due_cycle[0] != cycle);
      end
      if (due_cycle.size() > 0 && due_cycle[0] <= cycle) begin
        void'(due_cycle.pop_front());
        void'(due_tag.pop_front());
      end
    end
  end

  // HISTOGRAM
  // Empty when the first pair of an event is added, and every window the
  // sum of its three bins when the peak tree reads them
  logic [VTX_SUM_W-1:0] count[VTX_N_BIN];
  logic [VTX_SUM_W-1:0] sum[VTX_N_BIN];
  logic empty;
  logic sums_ok;
  int best;
  logic tie_by_count;
  logic tie_by_bin;

  always_comb begin
    empty   = hist == '0 && window == '0;
    sums_ok = 1'b1;
    best    = 0;
    for (int k = 0; k < VTX_N_BIN; k++) begin
      int expected;
      count[k] = hist[k*VTX_SUM_W+:VTX_SUM_W];
      sum[k]   = window[k*VTX_SUM_W+:VTX_SUM_W];
      expected = int'(hist[k*VTX_SUM_W+:VTX_SUM_W]);
      if (k > 0) expected += int'(hist[(k-1)*VTX_SUM_W+:VTX_SUM_W]);
      if (k < VTX_N_BIN - 1) expected += int'(hist[(k+1)*VTX_SUM_W+:VTX_SUM_W]);
      if (int'(sum[k]) != expected) sums_ok = 1'b0;
    end
    for (int k = 1; k < VTX_N_BIN; k++) begin
      if (sum[k] > sum[best] || (sum[k] == sum[best] && count[k] > count[best])) best = k;
    end
    tie_by_count = 1'b0;
    tie_by_bin   = 1'b0;
    for (int k = 0; k < VTX_N_BIN; k++) begin
      if (k != best && sum[k] == sum[best] && count[k] < count[best]) tie_by_count = 1'b1;
      if (k > best && sum[k] == sum[best] && count[k] == count[best]) tie_by_bin = 1'b1;
    end
  end

  logic [VTX_BIN_W-1:0] ref_bin;
  logic [VTX_SUM_W-1:0] ref_sum;
  logic read_now;

  assign read_now = have_ev && since == READ_AT;

  always @(posedge clk) begin
    if (rst_n && read_now) begin
      ref_bin <= VTX_BIN_W'(best);
      ref_sum <= sum[best];
    end
  end

  a_empty_at_fill :
  assert property (@(posedge clk) disable iff (!rst_n) have_ev && since == FIRST_ADD |-> empty);
  a_window_sums :
  assert property (@(posedge clk) disable iff (!rst_n) read_now |-> sums_ok);
  a_peak_key :
  assert property (@(posedge clk) disable iff (!rst_n)
    have_ev && since == PEAK_AT |-> peak_bin == ref_bin && peak_sum == ref_sum);

  // RANGE EDGES
  logic [3:0] edge_seen;  // entered in bin 0, in bin 127, rejected below, above
  logic pair_one_bin;

  always_comb begin
    int   bin_of  [2];
    logic eligible[2];
    edge_seen = '0;
    for (int lane = 0; lane < 2; lane++) begin
      logic signed [TRK_Z0_W-1:0] z0;
      z0 = in_trk[lane*VT_W+VT_Z0_LSB+:TRK_Z0_W];
      bin_of[lane] = (int'(z0) >>> cfg_vtx_bin_shift) + VTX_N_BIN / 2;
      eligible[lane] = in_valid[lane] && !in_trk[lane*VT_W+VT_SAT_BIT] &&
          in_trk[lane*VT_W+VT_LAYERS_LSB+:VTX_LAYERS_W] >= cfg_vtx_min_layers;
      if (eligible[lane]) begin
        if (bin_of[lane] == 0) edge_seen[0] = 1'b1;
        if (bin_of[lane] == VTX_N_BIN - 1) edge_seen[1] = 1'b1;
        if (bin_of[lane] == -1) edge_seen[2] = 1'b1;
        if (bin_of[lane] == VTX_N_BIN) edge_seen[3] = 1'b1;
      end
    end
    pair_one_bin = eligible[0] && eligible[1] && bin_of[0] == bin_of[1] && bin_of[0] >= 0 &&
        bin_of[0] < VTX_N_BIN;
  end

  // COVER POINTS
  c_tie_by_count :
  cover property (@(posedge clk) disable iff (!rst_n) read_now && sum[best] != '0 && tie_by_count);
  c_tie_by_bin :
  cover property (@(posedge clk) disable iff (!rst_n) read_now && sum[best] != '0 && tie_by_bin);
  c_enter_bin_first :
  cover property (@(posedge clk) disable iff (!rst_n) edge_seen[0]);
  c_enter_bin_last :
  cover property (@(posedge clk) disable iff (!rst_n) edge_seen[1]);
  c_reject_below :
  cover property (@(posedge clk) disable iff (!rst_n) edge_seen[2]);
  c_reject_above :
  cover property (@(posedge clk) disable iff (!rst_n) edge_seen[3]);
  c_pair_one_bin :
  cover property (@(posedge clk) disable iff (!rst_n) pair_one_bin);
  c_vertex_found :
  cover property (@(posedge clk) disable iff (!rst_n) m_vtx_valid && m_vtx_found);
  c_vertex_below_min :
  cover property (@(posedge clk) disable iff (!rst_n) m_vtx_valid && !m_vtx_found && m_vtx_sum != '0);
  c_reset_in_fill :
  cover property (@(posedge clk) $fell(rst_n) && have_ev && since >= 1 && since <= FILL_CYCLES);

endmodule

bind mtf_z0_hist mtf_z0_hist_chk u_mtf_z0_hist_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_vtx_ev          (s_vtx_ev),
    .s_vtx_ev_tag      (s_vtx_ev_tag),
    .s_vtx_ev_n_tracks (s_vtx_ev_n_tracks),
    .s_vtx_trk_valid   (s_vtx_trk_valid),
    .s_vtx_trk         (s_vtx_trk),
    .cfg_vtx_bin_shift (cfg_vtx_bin_shift),
    .cfg_vtx_min_layers(cfg_vtx_min_layers),
    .cfg_vtx_min_sum   (cfg_vtx_min_sum),
    .m_vtx_valid       (m_vtx_valid),
    .m_vtx_tag         (m_vtx_tag),
    .m_vtx_found       (m_vtx_found),
    .m_vtx_sum         (m_vtx_sum),
    .in_valid          (in_valid_reg),
    .in_trk            (in_trk_reg),
    .hist              (hist),
    .window            (window),
    .peak_sum          (peak_sum),
    .peak_bin          (peak_bin)
);

// The event-marker contract, bound as in the unit proof, so that the
// simulation checks its input assumptions as well as its outputs.
bind mtf_z0_hist mtf_z0_hist_contract #(
    .UNIT_PROOF(1'b1)
) u_mtf_z0_hist_contract (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_vtx_ev         (s_vtx_ev),
    .s_vtx_ev_tag     (s_vtx_ev_tag),
    .s_vtx_ev_n_tracks(s_vtx_ev_n_tracks),
    .m_vtx_valid      (m_vtx_valid),
    .m_vtx_tag        (m_vtx_tag),
    .m_vtx_found      (m_vtx_found),
    .m_vtx_z0         (m_vtx_z0),
    .m_vtx_mask       (m_vtx_mask)
);
