// Two pages of Hough cells filled by a wave that runs outward from the centre column pair.

module mtf_ht_array (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_stub,
    s_fs_start,
    s_fs_tag,
    rd_en,
    rd_page,
    rd_pair,
    rd_lower,
    rd_upper,
    m_evt_start,
    m_evt_tag,
    m_evt_page
);

  `include "mtf_defs.vh"

`ifdef MTF_WIDE
  localparam integer STAGE_PAIRS = 2;  // column pairs per wave stage
`else
  localparam integer STAGE_PAIRS = 1;
`endif
  localparam integer N_COL_PAIR = N_COL / 2;
  localparam integer N_STAGE = N_COL_PAIR / STAGE_PAIRS;
  localparam integer N_INC_STAGE = STAGE_PAIRS > 1 ? N_STAGE : N_STAGE - 1;  // stages that add
  localparam integer STEP_SHIFT = $clog2(STAGE_PAIRS);  // edge step to the next stage, inc << 1
  localparam integer PAIR_W = COL_W - 1;
  localparam integer COLUMN_W = N_LANE * N_BIN;  // lane i, bin j at bit i * N_BIN + j
  localparam integer STAGE_W = STAGE_PAIRS * COLUMN_W;  // pair p of a stage at p * COLUMN_W
  localparam integer EDGE_FRAC_W = 4;  // edges are in 1/16 phi LSB
  localparam integer EDGE_BIN_SHIFT = PHI_BIN_SHIFT + EDGE_FRAC_W;
  localparam integer EBIN_W = WIN_W - EDGE_BIN_SHIFT;  // signed bin of an edge
  localparam integer EDGE_OFFSET_INT = (N_BIN / 2) << EDGE_BIN_SHIFT;
  localparam [WIN_W-1:0] EDGE_OFFSET = EDGE_OFFSET_INT[WIN_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [N_LANE-1:0] s_fs_valid;
  input wire [N_LANE*FSTUB_W-1:0] s_fs_stub;
  input wire s_fs_start;
  input wire [TAG_W-1:0] s_fs_tag;
  input wire rd_en;
  input wire rd_page;
  input wire [PAIR_W-1:0] rd_pair;
  output reg [STAGE_W-1:0] rd_lower;
  output reg [STAGE_W-1:0] rd_upper;
  output wire m_evt_start;
  output wire [TAG_W-1:0] m_evt_tag;
  output wire m_evt_page;

  // Bins j with j >= bin, clipped to the array.
  function automatic [N_BIN-1:0] bins_from;
    input [EBIN_W-1:0] bin;
    begin
      if (bin[EBIN_W-1]) begin
        bins_from = {N_BIN{1'b1}};
      end else if (|bin[EBIN_W-2:BIN_W]) begin
        bins_from = {N_BIN{1'b0}};
      end else begin
        bins_from = {N_BIN{1'b1}} << bin[BIN_W-1:0];
      end
    end
  endfunction

  // Bins j with j <= bin, clipped to the array.
  function automatic [N_BIN-1:0] bins_to;
    input [EBIN_W-1:0] bin;
    begin
      if (bin[EBIN_W-1]) begin
        bins_to = {N_BIN{1'b0}};
      end else if (|bin[EBIN_W-2:BIN_W]) begin
        bins_to = {N_BIN{1'b1}};
      end else begin
        bins_to = {N_BIN{1'b1}} >> ~bin[BIN_W-1:0];
      end
    end
  endfunction

  function automatic in_window;
    input [COL_W-1:0] col_lo;
    input [COL_W-1:0] col_hi;
    input [COL_W-1:0] col;
    begin
      in_window = col_lo <= col && col <= col_hi;
    end
  endfunction

  // INPUT REGISTER
  reg                    in_start_reg;
  reg [       TAG_W-1:0] in_tag_reg;
  reg                    page_reg;  // page of the event entering the array
  reg [      N_LANE-1:0] in_active_reg;
  reg [N_LANE*PHI_W-1:0] in_phi_reg;
  reg [N_LANE*INC_W-1:0] in_inc_reg;
  reg [N_LANE*COL_W-1:0] in_col_lo_reg;
  reg [N_LANE*COL_W-1:0] in_col_hi_reg;

  always @(posedge clk) begin : input_control
    integer lane;
    if (!rst_n) begin
      in_start_reg  <= 1'b0;
      in_tag_reg    <= {TAG_W{1'b0}};
      page_reg      <= 1'b0;
      in_active_reg <= {N_LANE{1'b0}};
    end else begin
      in_start_reg <= s_fs_start;
      if (s_fs_start) begin
        in_tag_reg <= s_fs_tag;
        page_reg   <= ~page_reg;
      end
      for (lane = 0; lane < N_LANE; lane = lane + 1) begin
        in_active_reg[lane] <= s_fs_valid[lane] & s_fs_stub[lane*FSTUB_W+FS_WIN_VALID_BIT];
      end
    end
  end

  always @(posedge clk) begin : input_data
    integer lane;
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      in_phi_reg[lane*PHI_W+:PHI_W]    <= s_fs_stub[lane*FSTUB_W+FS_PHI_LSB+:PHI_W];
      in_inc_reg[lane*INC_W+:INC_W]    <= s_fs_stub[lane*FSTUB_W+FS_INC_LSB+:INC_W];
      in_col_lo_reg[lane*COL_W+:COL_W] <= s_fs_stub[lane*FSTUB_W+FS_COL_LO_LSB+:COL_W];
      in_col_hi_reg[lane*COL_W+:COL_W] <= s_fs_stub[lane*FSTUB_W+FS_COL_HI_LSB+:COL_W];
    end
  end

  // Only the phi, increment and column window of a stub reach the array.
  wire unused_stub_fields;
  assign unused_stub_fields = ^s_fs_stub;

  assign m_evt_start = in_start_reg;
  assign m_evt_tag = in_tag_reg;
  assign m_evt_page = page_reg;

  // CENTRE EDGES
  // The running sums are offset by half the bin range, so that an edge's bin is its top bits.
  reg [ N_LANE*WIN_W-1:0] centre_edge;
  reg [ N_LANE*WIN_W-1:0] centre_lower_edge;
  reg [ N_LANE*WIN_W-1:0] centre_upper_edge;
  reg [N_LANE*EBIN_W-1:0] centre_bin;

  always @* begin : centre_edges
    integer lane;
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      centre_edge[lane*WIN_W+:WIN_W] = {
        {(WIN_W - PHI_W - EDGE_FRAC_W) {in_phi_reg[lane*PHI_W+PHI_W-1]}},
        in_phi_reg[lane*PHI_W+:PHI_W],
        {EDGE_FRAC_W{1'b0}}
      } + EDGE_OFFSET;
      centre_lower_edge[lane*WIN_W+:WIN_W] = centre_edge[lane*WIN_W+:WIN_W] -
          {{(WIN_W - INC_W) {1'b0}}, in_inc_reg[lane*INC_W+:INC_W]};
      centre_upper_edge[lane*WIN_W+:WIN_W] = centre_edge[lane*WIN_W+:WIN_W] +
          {{(WIN_W - INC_W) {1'b0}}, in_inc_reg[lane*INC_W+:INC_W]};
      centre_bin[lane*EBIN_W+:EBIN_W] = centre_edge[lane*WIN_W+EDGE_BIN_SHIFT+:EBIN_W];
    end
  end

  // WAVE STAGES
  // Stage k holds the stubs of the column pairs (N_COL/2 - 1 - q, N_COL/2 + q) for q from
  // STAGE_PAIRS k on. A stage keeps one edge of each half at full width, the outer edge of its
  // first pair, and only the bin of the inner edge. With two pairs a stage, the outer edge of
  // the second pair is one add away and the next stage's edge is two increments away. The
  // last stage of a one-pair wave keeps bins only.
  wire [N_STAGE*N_LANE*WIN_W-1:0] feed_lower_edge;
  wire [N_STAGE*N_LANE*WIN_W-1:0] feed_upper_edge;
  wire [N_STAGE*N_LANE*EBIN_W-1:0] feed_lower_inner;
  wire [N_STAGE*N_LANE*EBIN_W-1:0] feed_upper_inner;
  wire [N_INC_STAGE*N_LANE*INC_W-1:0] feed_inc;
  wire [N_STAGE*N_LANE*COL_W-1:0] feed_col_lo;
  wire [N_STAGE*N_LANE*COL_W-1:0] feed_col_hi;
  wire [N_STAGE*N_LANE-1:0] feed_active;
  wire [N_STAGE-1:0] feed_start;
  wire [N_STAGE-1:0] feed_page;

  wire [N_STAGE*STAGE_W-1:0] stage_rd_lower;
  wire [N_STAGE*STAGE_W-1:0] stage_rd_upper;

  assign feed_lower_edge[0+:N_LANE*WIN_W]   = centre_lower_edge;
  assign feed_upper_edge[0+:N_LANE*WIN_W]   = centre_upper_edge;
  assign feed_lower_inner[0+:N_LANE*EBIN_W] = centre_bin;
  assign feed_upper_inner[0+:N_LANE*EBIN_W] = centre_bin;
  assign feed_inc[0+:N_LANE*INC_W]          = in_inc_reg;
  assign feed_col_lo[0+:N_LANE*COL_W]       = in_col_lo_reg;
  assign feed_col_hi[0+:N_LANE*COL_W]       = in_col_hi_reg;
  assign feed_active[0+:N_LANE]             = in_active_reg;
  assign feed_start[0]                      = in_start_reg;
  assign feed_page[0]                       = page_reg;

  genvar stage;
  genvar edge_lane;
  genvar pair;
  genvar page;
  generate
    for (stage = 0; stage < N_STAGE; stage = stage + 1) begin : gen_stage
      localparam integer FIRST_PAIR_INT = stage * STAGE_PAIRS;
      localparam [PAIR_W-1:0] STAGE_INDEX = FIRST_PAIR_INT[PAIR_W-1:0];

      reg                                      start_reg;
      reg                                      page_sel_reg;
      reg  [                       N_LANE-1:0] active_reg;
      reg  [                N_LANE*EBIN_W-1:0] lower_inner_reg;  // b(N_COL/2 - FIRST_PAIR)
      reg  [                N_LANE*EBIN_W-1:0] upper_inner_reg;  // b(N_COL/2 + FIRST_PAIR)
      reg  [                 N_LANE*COL_W-1:0] col_lo_reg;
      reg  [                 N_LANE*COL_W-1:0] col_hi_reg;
      wire [    STAGE_PAIRS*N_LANE*EBIN_W-1:0] lower_outer_bin;  // outer edge bin of each pair
      wire [    STAGE_PAIRS*N_LANE*EBIN_W-1:0] upper_outer_bin;
      wire [                      STAGE_W-1:0] lower_vote;
      wire [                      STAGE_W-1:0] upper_vote;

      // Edge bins from the inner edge of the stage outward.
      wire [(STAGE_PAIRS+1)*N_LANE*EBIN_W-1:0] lower_bins = {lower_outer_bin, lower_inner_reg};
      wire [(STAGE_PAIRS+1)*N_LANE*EBIN_W-1:0] upper_bins = {upper_outer_bin, upper_inner_reg};

      always @(posedge clk) begin
        if (!rst_n) begin
          start_reg    <= 1'b0;
          page_sel_reg <= 1'b0;
          active_reg   <= {N_LANE{1'b0}};
        end else begin
          start_reg    <= feed_start[stage];
          page_sel_reg <= feed_page[stage];
          active_reg   <= feed_active[stage*N_LANE+:N_LANE];
        end
      end

      always @(posedge clk) begin
        lower_inner_reg <= feed_lower_inner[stage*N_LANE*EBIN_W+:N_LANE*EBIN_W];
        upper_inner_reg <= feed_upper_inner[stage*N_LANE*EBIN_W+:N_LANE*EBIN_W];
        col_lo_reg      <= feed_col_lo[stage*N_LANE*COL_W+:N_LANE*COL_W];
        col_hi_reg      <= feed_col_hi[stage*N_LANE*COL_W+:N_LANE*COL_W];
      end

      // RUNNING SUMS
      if (stage < N_STAGE - 1 || STAGE_PAIRS > 1) begin : gen_carry
        reg [N_LANE*WIN_W-1:0] lower_edge_reg;  // e(N_COL/2 - FIRST_PAIR - 1)
        reg [N_LANE*WIN_W-1:0] upper_edge_reg;  // e(N_COL/2 + FIRST_PAIR + 1)
        reg [N_LANE*INC_W-1:0] inc_reg;

        always @(posedge clk) begin
          lower_edge_reg <= feed_lower_edge[stage*N_LANE*WIN_W+:N_LANE*WIN_W];
          upper_edge_reg <= feed_upper_edge[stage*N_LANE*WIN_W+:N_LANE*WIN_W];
          inc_reg        <= feed_inc[stage*N_LANE*INC_W+:N_LANE*INC_W];
        end

        for (edge_lane = 0; edge_lane < N_LANE; edge_lane = edge_lane + 1) begin : gen_lane
          wire [ WIN_W-1:0] lower_edge = lower_edge_reg[edge_lane*WIN_W+:WIN_W];
          wire [ WIN_W-1:0] upper_edge = upper_edge_reg[edge_lane*WIN_W+:WIN_W];
          wire [ WIN_W-1:0] inc = {{(WIN_W - INC_W) {1'b0}}, inc_reg[edge_lane*INC_W+:INC_W]};
          wire [EBIN_W-1:0] lower_last_bin;  // outer edge of the last pair
          wire [EBIN_W-1:0] upper_last_bin;

          assign lower_outer_bin[edge_lane*EBIN_W+:EBIN_W] = lower_edge[EDGE_BIN_SHIFT+:EBIN_W];
          assign upper_outer_bin[edge_lane*EBIN_W+:EBIN_W] = upper_edge[EDGE_BIN_SHIFT+:EBIN_W];

          if (STAGE_PAIRS > 1) begin : gen_second
            wire [WIN_W-1:0] lower_second = lower_edge - inc;
            wire [WIN_W-1:0] upper_second = upper_edge + inc;
            wire unused_fraction = ^{
              lower_second[EDGE_BIN_SHIFT-1:0], upper_second[EDGE_BIN_SHIFT-1:0]
            };

            assign lower_last_bin = lower_second[EDGE_BIN_SHIFT+:EBIN_W];
            assign upper_last_bin = upper_second[EDGE_BIN_SHIFT+:EBIN_W];
            assign lower_outer_bin[(N_LANE+edge_lane)*EBIN_W+:EBIN_W] = lower_last_bin;
            assign upper_outer_bin[(N_LANE+edge_lane)*EBIN_W+:EBIN_W] = upper_last_bin;
          end else begin : gen_first
            assign lower_last_bin = lower_edge[EDGE_BIN_SHIFT+:EBIN_W];
            assign upper_last_bin = upper_edge[EDGE_BIN_SHIFT+:EBIN_W];
          end

          if (stage < N_STAGE - 1) begin : gen_feed
            assign feed_lower_edge[((stage+1)*N_LANE+edge_lane)*WIN_W+:WIN_W] =
                lower_edge - (inc << STEP_SHIFT);
            assign feed_upper_edge[((stage+1)*N_LANE+edge_lane)*WIN_W+:WIN_W] =
                upper_edge + (inc << STEP_SHIFT);
            assign feed_lower_inner[((stage+1)*N_LANE+edge_lane)*EBIN_W+:EBIN_W] = lower_last_bin;
            assign feed_upper_inner[((stage+1)*N_LANE+edge_lane)*EBIN_W+:EBIN_W] = upper_last_bin;
          end
        end

        if (stage + 1 < N_INC_STAGE) begin : gen_inc
          assign feed_inc[(stage+1)*N_LANE*INC_W+:N_LANE*INC_W] = inc_reg;
        end
      end else begin : gen_carry
        reg [N_LANE*EBIN_W-1:0] lower_bin_reg;
        reg [N_LANE*EBIN_W-1:0] upper_bin_reg;

        always @(posedge clk) begin : outer_bins
          integer bin_lane;
          for (bin_lane = 0; bin_lane < N_LANE; bin_lane = bin_lane + 1) begin
            lower_bin_reg[bin_lane*EBIN_W+:EBIN_W] <=
                feed_lower_edge[(stage*N_LANE+bin_lane)*WIN_W+EDGE_BIN_SHIFT+:EBIN_W];
            upper_bin_reg[bin_lane*EBIN_W+:EBIN_W] <=
                feed_upper_edge[(stage*N_LANE+bin_lane)*WIN_W+EDGE_BIN_SHIFT+:EBIN_W];
          end
        end

        assign lower_outer_bin = lower_bin_reg;
        assign upper_outer_bin = upper_bin_reg;
      end

      if (stage < N_STAGE - 1) begin : gen_pass
        assign feed_col_lo[(stage+1)*N_LANE*COL_W+:N_LANE*COL_W] = col_lo_reg;
        assign feed_col_hi[(stage+1)*N_LANE*COL_W+:N_LANE*COL_W] = col_hi_reg;
        assign feed_active[(stage+1)*N_LANE+:N_LANE] = active_reg;
        assign feed_start[stage+1] = start_reg;
        assign feed_page[stage+1] = page_sel_reg;
      end

      // VOTES
      for (pair = 0; pair < STAGE_PAIRS; pair = pair + 1) begin : gen_pair
        localparam integer LOWER_COL_INT = N_COL_PAIR - 1 - FIRST_PAIR_INT - pair;
        localparam integer UPPER_COL_INT = N_COL_PAIR + FIRST_PAIR_INT + pair;
        localparam [COL_W-1:0] LOWER_COL = LOWER_COL_INT[COL_W-1:0];
        localparam [COL_W-1:0] UPPER_COL = UPPER_COL_INT[COL_W-1:0];

        reg [COLUMN_W-1:0] pair_lower_vote;
        reg [COLUMN_W-1:0] pair_upper_vote;

        always @* begin : votes
          integer lane;
          for (lane = 0; lane < N_LANE; lane = lane + 1) begin
            pair_lower_vote[lane*N_BIN+:N_BIN] =
                bins_from(lower_bins[((pair+1)*N_LANE+lane)*EBIN_W+:EBIN_W]) &
                bins_to(lower_bins[(pair*N_LANE+lane)*EBIN_W+:EBIN_W]) &
                {N_BIN{active_reg[lane] && in_window(col_lo_reg[lane*COL_W+:COL_W],
                                                     col_hi_reg[lane*COL_W+:COL_W], LOWER_COL)}};
            pair_upper_vote[lane*N_BIN+:N_BIN] =
                bins_from(upper_bins[(pair*N_LANE+lane)*EBIN_W+:EBIN_W]) &
                bins_to(upper_bins[((pair+1)*N_LANE+lane)*EBIN_W+:EBIN_W]) &
                {N_BIN{active_reg[lane] && in_window(col_lo_reg[lane*COL_W+:COL_W],
                                                     col_hi_reg[lane*COL_W+:COL_W], UPPER_COL)}};
          end
        end

        assign lower_vote[pair*COLUMN_W+:COLUMN_W] = pair_lower_vote;
        assign upper_vote[pair*COLUMN_W+:COLUMN_W] = pair_upper_vote;
      end

      // CELLS
      // The event marker clears the pairs of its own page as it passes, so a page never needs
      // a reset and never shows the votes of the event two slots earlier.
      for (page = 0; page < 2; page = page + 1) begin : gen_page
        localparam PAGE_INDEX = page;
        reg [STAGE_W-1:0] lower_reg;
        reg [STAGE_W-1:0] upper_reg;

        always @(posedge clk) begin
          if (page_sel_reg == PAGE_INDEX) begin
            lower_reg <= (start_reg ? {STAGE_W{1'b0}} : lower_reg) | lower_vote;
            upper_reg <= (start_reg ? {STAGE_W{1'b0}} : upper_reg) | upper_vote;
          end
        end
      end

      // READ SELECT
      // The request is decoded into one select flop per page next to the stage, so the data
      // of a request leaves the array one cycle later and no global select reaches the cells.
      reg read_page0_reg;
      reg read_page1_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          read_page0_reg <= 1'b0;
          read_page1_reg <= 1'b0;
        end else begin
          read_page0_reg <= rd_en && rd_pair == STAGE_INDEX && !rd_page;
          read_page1_reg <= rd_en && rd_pair == STAGE_INDEX && rd_page;
        end
      end

      assign stage_rd_lower[stage*STAGE_W+:STAGE_W] =
          ({STAGE_W{read_page0_reg}} & gen_page[0].lower_reg) |
          ({STAGE_W{read_page1_reg}} & gen_page[1].lower_reg);
      assign stage_rd_upper[stage*STAGE_W+:STAGE_W] =
          ({STAGE_W{read_page0_reg}} & gen_page[0].upper_reg) |
          ({STAGE_W{read_page1_reg}} & gen_page[1].upper_reg);
    end
  endgenerate

  // READ MUX
  // An AND-OR select over the 16 stages of a full-size array, 768 bits a half-stage in the
  // default build and 1,536 in the wide one.
  always @* begin : read_mux
    integer read_stage;
    rd_lower = {STAGE_W{1'b0}};
    rd_upper = {STAGE_W{1'b0}};
    for (read_stage = 0; read_stage < N_STAGE; read_stage = read_stage + 1) begin
      rd_lower = rd_lower | stage_rd_lower[read_stage*STAGE_W+:STAGE_W];
      rd_upper = rd_upper | stage_rd_upper[read_stage*STAGE_W+:STAGE_W];
    end
  end

endmodule
