// Primary-vertex estimate of each event from a weighted z0 histogram of its selected tracks.

module mtf_z0_hist (
    clk,
    rst_n,
    s_vtx_ev,
    s_vtx_ev_tag,
    s_vtx_ev_n_tracks,
    s_vtx_trk_valid,
    s_vtx_trk,
    cfg_vtx_bin_shift,
    cfg_vtx_min_layers,
    cfg_vtx_win,
    cfg_vtx_min_sum,
    cfg_vtx_weight,
    m_vtx_valid,
    m_vtx_tag,
    m_vtx_found,
    m_vtx_z0,
    m_vtx_sum,
    m_vtx_mask
);

  `include "mtf_defs.vh"

  localparam integer RECORD_AT = T_VTX_DONE - T_VTX_EV;  // record, cycles after the marker
  localparam integer FILL_CYCLES = N_TRACK / 2;
  // The peak tree reads the bins at READ_AT, then come VTX_BIN_W tree
  // levels, the vertex fields, the window edges and the mask.
  localparam integer READ_AT = RECORD_AT - VTX_BIN_W - 3;
  localparam integer WEIGHT_INDEX_W = $clog2(VTX_N_WEIGHT);
  localparam integer QPT_INDEX_W = TRK_QPT_W - VTX_QPT_SHIFT;
  localparam integer EDGE_W = VTX_Z0_W + 2;  // window edges, signed
  localparam integer STORE_W = N_TRACK * TRK_Z0_W;
  localparam integer BIN_TOP_W = TRK_Z0_W - VTX_BIN_W + 1;

  // PORTS
  input wire clk;
  input wire rst_n;
  // event marker, then two tracks per cycle
  input wire s_vtx_ev;
  input wire [TAG_W-1:0] s_vtx_ev_tag;
  input wire [NCAND_W-1:0] s_vtx_ev_n_tracks;
  input wire [1:0] s_vtx_trk_valid;
  input wire [2*VT_W-1:0] s_vtx_trk;
  // configuration
  input wire [VTX_SHIFT_W-1:0] cfg_vtx_bin_shift;
  input wire [VTX_LAYERS_W-1:0] cfg_vtx_min_layers;
  input wire [VTX_WIN_W-1:0] cfg_vtx_win;
  input wire [VTX_SUM_W-1:0] cfg_vtx_min_sum;
  input wire [VTX_N_WEIGHT*VTX_WEIGHT_W-1:0] cfg_vtx_weight;
  // vertex record
  output wire m_vtx_valid;
  output wire [TAG_W-1:0] m_vtx_tag;
  output wire m_vtx_found;
  output wire [VTX_Z0_W-1:0] m_vtx_z0;
  output wire [VTX_SUM_W-1:0] m_vtx_sum;
  output wire [N_TRACK-1:0] m_vtx_mask;

  // EVENT TIMING
  // ev_reg[p] is set p cycles after the marker.
  reg [RECORD_AT-1:1] ev_reg;
  reg m_vtx_valid_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [NCAND_W-1:0] n_tracks_reg;

  wire fill = |ev_reg[FILL_CYCLES:1];
  wire clear = ev_reg[READ_AT];
  wire record_next = ev_reg[RECORD_AT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_reg <= {(RECORD_AT - 1) {1'b0}};
      m_vtx_valid_reg <= 1'b0;
    end else begin
      ev_reg <= {ev_reg[RECORD_AT-2:1], s_vtx_ev};
      m_vtx_valid_reg <= record_next;
    end
  end

  always @(posedge clk) begin
    if (s_vtx_ev) begin
      tag_reg <= s_vtx_ev_tag;
      n_tracks_reg <= s_vtx_ev_n_tracks;
    end
  end

  // INPUT REGISTERS
  // Lanes count only in the fill cycles after a marker.
  reg [1:0] in_valid_reg;
  reg in_fill_reg;
  reg [2*VT_W-1:0] in_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 2'b00;
      in_fill_reg  <= 1'b0;
    end else begin
      in_valid_reg <= s_vtx_trk_valid & {2{fill}};
      in_fill_reg  <= fill;
    end
  end

  always @(posedge clk) begin
    in_trk_reg <= s_vtx_trk;
  end

  // BIN AND WEIGHT
  wire [1:0] enter;
  wire [2*VTX_BIN_W-1:0] bin;
  wire [2*VTX_WEIGHT_W-1:0] weight;

  genvar gl;
  generate
    for (gl = 0; gl < 2; gl = gl + 1) begin : g_lane
      wire [VT_W-1:0] trk = in_trk_reg[gl*VT_W+:VT_W];
      wire signed [TRK_Z0_W-1:0] z0 = trk[VT_Z0_LSB+:TRK_Z0_W];
      wire [TRK_QPT_W-1:0] qpt = trk[VT_QPT_LSB+:TRK_QPT_W];
      wire [VTX_LAYERS_W-1:0] layers = trk[VT_LAYERS_LSB+:VTX_LAYERS_W];
      wire signed [TRK_Z0_W-1:0] z0_bin = z0 >>> cfg_vtx_bin_shift;
      wire [BIN_TOP_W-1:0] bin_top = z0_bin[TRK_Z0_W-1:VTX_BIN_W-1];
      wire in_range = &bin_top || ~|bin_top;
      wire [QPT_INDEX_W-1:0] qpt_index = qpt[TRK_QPT_W-1:VTX_QPT_SHIFT];
      wire beyond = |qpt_index[QPT_INDEX_W-1:WEIGHT_INDEX_W];
      wire [WEIGHT_INDEX_W-1:0] weight_index =
          beyond ? {WEIGHT_INDEX_W{1'b1}} : qpt_index[WEIGHT_INDEX_W-1:0];
      // the sent-order index equals the lane's position and is only checked
      wire unused_trk = |{trk[VT_W-1:VT_INDEX_LSB], qpt[VTX_QPT_SHIFT-1:0]};

      assign enter[gl] = in_valid_reg[gl] && !trk[VT_SAT_BIT] && layers >= cfg_vtx_min_layers &&
          in_range;
      assign bin[gl*VTX_BIN_W+:VTX_BIN_W] = {!z0_bin[VTX_BIN_W-1], z0_bin[VTX_BIN_W-2:0]};
      assign weight[gl*VTX_WEIGHT_W+:VTX_WEIGHT_W] =
          cfg_vtx_weight[weight_index*VTX_WEIGHT_W+:VTX_WEIGHT_W];
    end
  endgenerate

  // Two tracks in one bin go in lane 0 with their summed weight
  wire same_bin = enter[0] && enter[1] && bin[0+:VTX_BIN_W] == bin[VTX_BIN_W+:VTX_BIN_W];
  wire [VTX_WEIGHT_W:0] weight_pair = {1'b0, weight[0+:VTX_WEIGHT_W]} +
      {1'b0, weight[VTX_WEIGHT_W+:VTX_WEIGHT_W]};

  reg [1:0] add_enter_reg;
  reg [2*VTX_BIN_W-1:0] add_bin_reg;
  reg [VTX_WEIGHT_W:0] add_weight0_reg;
  reg [VTX_WEIGHT_W:0] add_weight1_reg;
  reg [VTX_WEIGHT_W:0] add_pair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      add_enter_reg <= 2'b00;
    end else begin
      add_enter_reg <= {enter[1] && !same_bin, enter[0]};
    end
  end

  always @(posedge clk) begin
    add_bin_reg <= bin;
    add_weight0_reg <= same_bin ? weight_pair : {1'b0, weight[0+:VTX_WEIGHT_W]};
    add_weight1_reg <= {1'b0, weight[VTX_WEIGHT_W+:VTX_WEIGHT_W]};
    add_pair_reg <= weight_pair;
  end

  // HISTOGRAM
  // Each bin keeps its own count and the sum of its window, so the peak tree
  // can start from flops. A window sees both lanes when their bins are
  // within one of its centre, and then adds the pair's weight.
  localparam [VTX_N_BIN-1:0] ONE_BIN = {{(VTX_N_BIN - 1) {1'b0}}, 1'b1};

  wire [VTX_N_BIN-1:0] hit0 = add_enter_reg[0] ? ONE_BIN << add_bin_reg[0+:VTX_BIN_W] : 0;
  wire [VTX_N_BIN-1:0] hit1 = add_enter_reg[1] ? ONE_BIN << add_bin_reg[VTX_BIN_W+:VTX_BIN_W] : 0;
  wire [VTX_N_BIN-1:0] near0 = hit0 | (hit0 << 1) | (hit0 >> 1);
  wire [VTX_N_BIN-1:0] near1 = hit1 | (hit1 << 1) | (hit1 >> 1);
  wire [VTX_N_BIN*VTX_SUM_W-1:0] hist;
  wire [VTX_N_BIN*VTX_SUM_W-1:0] window;

  genvar gb;
  generate
    for (gb = 0; gb < VTX_N_BIN; gb = gb + 1) begin : g_bin
      reg [VTX_SUM_W-1:0] count_reg;
      reg [VTX_SUM_W-1:0] window_reg;

      wire [VTX_WEIGHT_W:0] count_add =
          hit0[gb] ? add_weight0_reg : hit1[gb] ? add_weight1_reg : {(VTX_WEIGHT_W + 1) {1'b0}};
      wire [VTX_WEIGHT_W:0] window_add =
          near0[gb] && near1[gb] ? add_pair_reg :
          near0[gb] ? add_weight0_reg :
          near1[gb] ? add_weight1_reg : {(VTX_WEIGHT_W + 1) {1'b0}};

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          count_reg  <= {VTX_SUM_W{1'b0}};
          window_reg <= {VTX_SUM_W{1'b0}};
        end else begin
          count_reg  <= count_reg + {{(VTX_SUM_W - VTX_WEIGHT_W - 1) {1'b0}}, count_add};
          window_reg <= window_reg + {{(VTX_SUM_W - VTX_WEIGHT_W - 1) {1'b0}}, window_add};
        end
      end

      assign hist[gb*VTX_SUM_W+:VTX_SUM_W]   = count_reg;
      assign window[gb*VTX_SUM_W+:VTX_SUM_W] = window_reg;
    end
  endgenerate

  // PEAK
  wire [VTX_SUM_W-1:0] peak_sum;
  wire [VTX_BIN_W-1:0] peak_bin;

  mtf_z0_hist_peak u_peak (
      .clk     (clk),
      .s_count (hist),
      .s_window(window),
      .m_sum   (peak_sum),
      .m_bin   (peak_bin)
  );

  // VERTEX FIELDS
  // The bin centre is (k - 64) * 2^s + 2^(s - 1), and the low s bits of the
  // shifted offset are zero, so the half bin is ORed in.
  wire [VTX_Z0_W-1:0] bin_offset = {
    {(VTX_Z0_W - VTX_BIN_W + 1) {!peak_bin[VTX_BIN_W-1]}}, peak_bin[VTX_BIN_W-2:0]
  };
  wire [VTX_Z0_W-1:0] half_bin = ({{(VTX_Z0_W - 1) {1'b0}}, 1'b1} << cfg_vtx_bin_shift) >> 1;
  wire [VTX_Z0_W-1:0] centre = (bin_offset << cfg_vtx_bin_shift) | half_bin;
  wire found = peak_sum >= cfg_vtx_min_sum;

  reg field_found_reg;
  reg [VTX_Z0_W-1:0] field_z0_reg;
  reg [VTX_SUM_W-1:0] field_sum_reg;

  always @(posedge clk) begin
    field_found_reg <= found;
    field_z0_reg <= found ? centre : {VTX_Z0_W{1'b0}};
    field_sum_reg <= peak_sum;
  end

  // WINDOW EDGES
  wire [EDGE_W-1:0] z0_wide = {{2{field_z0_reg[VTX_Z0_W-1]}}, field_z0_reg};
  wire [EDGE_W-1:0] win_wide = {2'b00, cfg_vtx_win};

  reg edge_found_reg;
  reg [VTX_Z0_W-1:0] edge_z0_reg;
  reg [VTX_SUM_W-1:0] edge_sum_reg;
  reg signed [EDGE_W-1:0] edge_low_reg;
  reg signed [EDGE_W-1:0] edge_high_reg;

  always @(posedge clk) begin
    edge_found_reg <= field_found_reg;
    edge_z0_reg <= field_z0_reg;
    edge_sum_reg <= field_sum_reg;
    edge_low_reg <= z0_wide - win_wide;
    edge_high_reg <= z0_wide + win_wide;
  end

  // TRACK Z0 STORE
  // Each fill cycle shifts one pair in from the top, so after the fill
  // track i sits at position i.
  reg [STORE_W-1:0] store_reg;

  wire [2*TRK_Z0_W-1:0] in_z0_pair = {
    in_trk_reg[VT_W+VT_Z0_LSB+:TRK_Z0_W], in_trk_reg[VT_Z0_LSB+:TRK_Z0_W]
  };

  always @(posedge clk) begin
    if (in_fill_reg) begin
      store_reg <= {in_z0_pair, store_reg[STORE_W-1:2*TRK_Z0_W]};
    end
  end

  // MASK
  wire [N_TRACK-1:0] mask;

  genvar gt;
  generate
    for (gt = 0; gt < N_TRACK; gt = gt + 1) begin : g_track
      localparam [NCAND_W-1:0] INDEX = gt;
      wire signed [EDGE_W-1:0] z0 = {
        {(EDGE_W - TRK_Z0_W) {store_reg[gt*TRK_Z0_W+TRK_Z0_W-1]}}, store_reg[gt*TRK_Z0_W+:TRK_Z0_W]
      };

      assign mask[gt] = edge_found_reg && INDEX < n_tracks_reg && z0 >= edge_low_reg &&
          z0 <= edge_high_reg;
    end
  endgenerate

  // VERTEX RECORD
  reg [TAG_W-1:0] m_vtx_tag_reg;
  reg m_vtx_found_reg;
  reg [VTX_Z0_W-1:0] m_vtx_z0_reg;
  reg [VTX_SUM_W-1:0] m_vtx_sum_reg;
  reg [N_TRACK-1:0] m_vtx_mask_reg;

  always @(posedge clk) begin
    if (record_next) begin
      m_vtx_tag_reg   <= tag_reg;
      m_vtx_found_reg <= edge_found_reg;
      m_vtx_z0_reg    <= edge_z0_reg;
      m_vtx_sum_reg   <= edge_sum_reg;
      m_vtx_mask_reg  <= mask;
    end else begin
      m_vtx_tag_reg   <= {TAG_W{1'b0}};
      m_vtx_found_reg <= 1'b0;
      m_vtx_z0_reg    <= {VTX_Z0_W{1'b0}};
      m_vtx_sum_reg   <= {VTX_SUM_W{1'b0}};
      m_vtx_mask_reg  <= {N_TRACK{1'b0}};
    end
  end

  assign m_vtx_valid = m_vtx_valid_reg;
  assign m_vtx_tag = m_vtx_tag_reg;
  assign m_vtx_found = m_vtx_found_reg;
  assign m_vtx_z0 = m_vtx_z0_reg;
  assign m_vtx_sum = m_vtx_sum_reg;
  assign m_vtx_mask = m_vtx_mask_reg;

endmodule
