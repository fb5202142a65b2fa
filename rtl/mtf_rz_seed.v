// One r-z seed of the r-z filter: cot, z0, the closest stub on each outer layer and the ranking key.

module mtf_rz_seed (
    clk,
    seed_valid,
    dz,
    inv_dr,
    r_nom_inner,
    z_inner,
    delta,
    outer_valid,
    r_nom_outer,
    z_win_outer,
    cfg_z0_win,
    cfg_cot_win,
    cfg_min_layers,
    eligible,
    layers,
    residual,
    cot,
    z0,
    joined,
    pick
);

  `include "mtf_defs.vh"

  localparam integer N_OUTER = (N_LAYER > 2) ? N_LAYER - 2 : 1;  // slots for joining layers
  localparam integer DZ_W = Z_W + 1;
  localparam integer COT_SHIFT = 16;
  localparam integer COT_PRODUCT_W = DZ_W + INV_DR_W + 1;
  localparam integer COT_FULL_W = COT_PRODUCT_W - COT_SHIFT;
  localparam integer Z_SHIFT = 13;
  localparam integer R_PRODUCT_W = R_W + 1 + COT_W;
  localparam integer R_COT_W = R_PRODUCT_W - Z_SHIFT;
  localparam integer Z0_FULL_W = R_COT_W + 1;
  localparam integer E_W = R_COT_W + 1;
  localparam integer DELTA_W = Z_W + 1;
  localparam integer DIFF_W = E_W + 1;
  localparam integer PREFIX_LEVELS = $clog2(DIFF_W);
  localparam integer DISTANCE_W = WIN16_W + 1;  // saturated |z_t - zp_l|
  localparam integer RESIDUAL_W = 16;  // residual sum, saturated
  localparam integer RESIDUAL_SUM_W = RESIDUAL_W + ((N_OUTER > 1) ? $clog2(N_OUTER) : 1);
  localparam integer PICK_W = $clog2(N_LIST);
  localparam integer LAYERS_W = (N_LAYER < 4) ? 3 : $clog2(N_LAYER + 1);  // MIN_LAYERS width

  localparam [COT_PRODUCT_W-1:0] COT_ROUND = 1 << (COT_SHIFT - 1);
  localparam [DISTANCE_W-1:0] DISTANCE_MAX = {DISTANCE_W{1'b1}};
  localparam [RESIDUAL_SUM_W-1:0] RESIDUAL_MAX = {
    {(RESIDUAL_SUM_W - RESIDUAL_W) {1'b0}}, {RESIDUAL_W{1'b1}}
  };

  // PORTS
  input wire clk;
  input wire seed_valid;  // stage 2
  input wire [DZ_W-1:0] dz;  // stage 2
  input wire [INV_DR_W-1:0] inv_dr;  // stage 2
  input wire [R_W-1:0] r_nom_inner;  // stage 4
  input wire [Z_W-1:0] z_inner;  // stage 5
  input wire [N_OUTER*N_LIST*DELTA_W-1:0] delta;  // stage 6, z_t - z_inner
  input wire [N_OUTER*N_LIST-1:0] outer_valid;  // stage 7
  input wire [N_OUTER*R_W-1:0] r_nom_outer;
  input wire [N_OUTER*WIN16_W-1:0] z_win_outer;
  input wire [WIN16_W-1:0] cfg_z0_win;
  input wire [WIN16_W-1:0] cfg_cot_win;
  input wire [2:0] cfg_min_layers;
  output wire eligible;  // stage 9
  output wire [LAYERS_W-1:0] layers;
  output wire [RESIDUAL_W-1:0] residual;
  output wire [COT_W-1:0] cot;
  output wire [Z_W-1:0] z0;
  output wire [N_OUTER-1:0] joined;
  output wire [N_OUTER*PICK_W-1:0] pick;

  integer outer;

  // STAGE 2: SLOPE PRODUCT
  reg signed [COT_PRODUCT_W-1:0] cot_product_reg;
  reg ok3_reg;

  always @(posedge clk) begin
    cot_product_reg <= $signed(dz) * $signed({1'b0, inv_dr});
    ok3_reg <= seed_valid;
  end

  // STAGE 3: SLOPE ROUNDING
  wire signed [COT_PRODUCT_W-1:0] cot_sum;
  wire unused_cot_fraction;
  reg signed [COT_FULL_W-1:0] cot_full_reg;
  reg ok4_reg;

  assign cot_sum = cot_product_reg + COT_ROUND;
  assign unused_cot_fraction = ^cot_sum[COT_SHIFT-1:0];

  always @(posedge clk) begin
    cot_full_reg <= cot_sum[COT_PRODUCT_W-1:COT_SHIFT];
    ok4_reg <= ok3_reg;
  end

  // STAGE 4: RADIUS PRODUCTS AND SLOPE WINDOW
  // A cot outside the job field fails the seed even if COT_WIN would pass it.
  wire signed [COT_W-1:0] cot_field;
  wire cot_fits;
  wire signed [COT_FULL_W:0] cot_full;
  wire signed [COT_FULL_W:0] cot_win;
  wire signed [COT_FULL_W:0] cot_low_margin;
  wire cot_within;
  reg signed [R_PRODUCT_W-1:0] inner_product_reg;
  reg [COT_W-1:0] cot5_reg;
  reg ok5_reg;

  assign cot_field = cot_full_reg[COT_W-1:0];
  assign cot_fits = (&cot_full_reg[COT_FULL_W-1:COT_W-1]) || !(|cot_full_reg[COT_FULL_W-1:COT_W-1]);
  assign cot_full = {cot_full_reg[COT_FULL_W-1], cot_full_reg};
  assign cot_win = {{(COT_FULL_W + 1 - WIN16_W) {1'b0}}, cfg_cot_win};
  assign cot_low_margin = cot_full + cot_win;
  assign cot_within = (cot_full <= cot_win) && !cot_low_margin[COT_FULL_W];

  always @(posedge clk) begin
    inner_product_reg <= $signed({1'b0, r_nom_inner}) * cot_field;
    cot5_reg <= cot_field;
    ok5_reg <= ok4_reg && cot_fits && cot_within;
  end

  // STAGE 5: INTERCEPT
  // round(P, 13) is floor(P / 2^13) plus bit 12 of P, so z_inner - round(P, 13)
  // takes one adder, with the negated rounding bit as its carry in.
  wire [R_COT_W-1:0] inner_floor;
  wire inner_half;
  wire unused_inner_fraction;
  reg signed [Z0_FULL_W-1:0] z0_full_reg;
  reg [COT_W-1:0] cot6_reg;
  reg ok6_reg;

  assign inner_floor = inner_product_reg[R_PRODUCT_W-1:Z_SHIFT];
  assign inner_half = inner_product_reg[Z_SHIFT-1];
  assign unused_inner_fraction = ^inner_product_reg[Z_SHIFT-2:0];

  always @(posedge clk) begin
    z0_full_reg <= {{(Z0_FULL_W - Z_W) {z_inner[Z_W-1]}}, z_inner} +
        {~inner_floor[R_COT_W-1], ~inner_floor} + {{(Z0_FULL_W - 1) {1'b0}}, ~inner_half};
    cot6_reg <= cot5_reg;
    ok6_reg <= ok5_reg;
  end

  // STAGE 6: INTERCEPT WINDOW
  // A z0 outside the job field fails the seed even if Z0_WIN would pass it.
  wire signed [Z_W-1:0] z0_field;
  wire z0_fits;
  wire signed [Z0_FULL_W:0] z0_full;
  wire signed [Z0_FULL_W:0] z0_win;
  wire signed [Z0_FULL_W:0] z0_low_margin;
  wire z0_within;
  reg [COT_W-1:0] cot7_reg;
  reg [Z_W-1:0] z07_reg;
  reg ok7_reg;

  assign z0_field = z0_full_reg[Z_W-1:0];
  assign z0_fits = (&z0_full_reg[Z0_FULL_W-1:Z_W-1]) || !(|z0_full_reg[Z0_FULL_W-1:Z_W-1]);
  assign z0_full = {z0_full_reg[Z0_FULL_W-1], z0_full_reg};
  assign z0_win = {{(Z0_FULL_W + 1 - WIN16_W) {1'b0}}, cfg_z0_win};
  assign z0_low_margin = z0_full + z0_win;
  assign z0_within = (z0_full <= z0_win) && !z0_low_margin[Z0_FULL_W];

  always @(posedge clk) begin
    cot7_reg <= cot6_reg;
    z07_reg  <= z0_field;
    ok7_reg  <= ok6_reg && z0_fits && z0_within;
  end

  // OUTER LAYERS
  // z_t - zp_l = (z_t - z_inner) + (inner_rounded - outer_rounded), so the
  // stub terms are formed once per inner stub by the filter and each seed adds
  // its own layer offset.
  wire [N_OUTER-1:0] joined_next;
  wire [N_OUTER*PICK_W-1:0] pick_next;
  wire [N_OUTER*RESIDUAL_W-1:0] best_next;

  genvar layer;
  genvar stub;
  genvar level;
  genvar position;
  generate
    for (layer = 0; layer < N_OUTER; layer = layer + 1) begin : g_outer
      wire [WIN16_W-1:0] z_win;
      reg signed [R_PRODUCT_W-1:0] product_reg;
      wire [R_COT_W-1:0] outer_floor;
      wire outer_half;
      wire unused_outer_fraction;
      reg signed [E_W-1:0] offset_reg;
      wire [N_LIST-1:0] wins;
      wire [N_LIST-1:0] near;
      wire [N_LIST*DISTANCE_W-1:0] distance;
      reg [PICK_W-1:0] pick_index;
      reg [DISTANCE_W-1:0] best_distance;
      integer index;

      // stage 4: product
      always @(posedge clk) begin
        product_reg <= $signed({1'b0, r_nom_outer[layer*R_W+:R_W]}) * cot_field;
      end

      // stage 5: offset
      // round(Pa, 13) - round(Pl, 13) as one sum, with both rounding bits as
      // single-bit terms.
      assign outer_floor = product_reg[R_PRODUCT_W-1:Z_SHIFT];
      assign outer_half = product_reg[Z_SHIFT-1];
      assign unused_outer_fraction = ^product_reg[Z_SHIFT-2:0];

      always @(posedge clk) begin
        offset_reg <= {inner_floor[R_COT_W-1], inner_floor} +
            {~outer_floor[R_COT_W-1], ~outer_floor} + {{(E_W - 1) {1'b0}}, inner_half} +
            {{(E_W - 1) {1'b0}}, ~outer_half};
      end

      // stage 6: distances
      // The negation of a difference keeps its bits up to the lowest set bit
      // and inverts the rest. The absolute value therefore takes a prefix OR
      // of log depth after the one carry chain, in place of a second adder.
      for (stub = 0; stub < N_LIST; stub = stub + 1) begin : g_stub
        wire [DELTA_W-1:0] stub_delta;
        wire signed [DIFF_W-1:0] diff;
        wire [(PREFIX_LEVELS+1)*DIFF_W-1:0] lower_set;  // prefix OR of diff, by level
        wire [DIFF_W-1:0] flip;
        wire [DIFF_W-1:0] distance_full;
        reg [DISTANCE_W-1:0] distance_reg;

        assign stub_delta = delta[(layer*N_LIST+stub)*DELTA_W+:DELTA_W];
        assign diff = {{(DIFF_W - DELTA_W) {stub_delta[DELTA_W-1]}}, stub_delta} +
            {offset_reg[E_W-1], offset_reg};

        // prefix OR
        assign lower_set[DIFF_W-1:0] = diff;
        for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin : g_level
          for (position = 0; position < DIFF_W; position = position + 1) begin : g_position
            localparam integer BLOCK_TOP = ((position >> level) << level) - 1;

            if ((position >> level) % 2 == 1) begin : g_join
              assign lower_set[(level+1)*DIFF_W+position] = lower_set[level*DIFF_W+position] |
                  lower_set[level*DIFF_W+BLOCK_TOP];
            end else begin : g_keep
              assign lower_set[(level+1)*DIFF_W+position] = lower_set[level*DIFF_W+position];
            end
          end
        end

        assign flip = {DIFF_W{diff[DIFF_W-1]}} & {lower_set[PREFIX_LEVELS*DIFF_W+:DIFF_W-1], 1'b0};
        assign distance_full = diff ^ flip;

        always @(posedge clk) begin
          if (|distance_full[DIFF_W-1:DISTANCE_W]) begin
            distance_reg <= DISTANCE_MAX;
          end else begin
            distance_reg <= distance_full[DISTANCE_W-1:0];
          end
        end

        assign distance[stub*DISTANCE_W+:DISTANCE_W] = distance_reg;
      end

      // stage 7: closest stub
      // A stub beats a lower list index only with a strictly smaller distance,
      // which leaves the lower index on a tie.
      assign z_win = z_win_outer[layer*WIN16_W+:WIN16_W];

      for (stub = 0; stub < N_LIST; stub = stub + 1) begin : g_compare
        reg beaten;
        integer other;

        always @(*) begin
          beaten = 1'b0;
          for (other = 0; other < N_LIST; other = other + 1) begin
            if (other < stub && outer_valid[layer*N_LIST+other] &&
                distance[other*DISTANCE_W+:DISTANCE_W] <= distance[stub*DISTANCE_W+:DISTANCE_W]) begin
              beaten = 1'b1;
            end
            if (other > stub && outer_valid[layer*N_LIST+other] &&
                distance[other*DISTANCE_W+:DISTANCE_W] < distance[stub*DISTANCE_W+:DISTANCE_W]) begin
              beaten = 1'b1;
            end
          end
        end

        assign wins[stub] = outer_valid[layer*N_LIST+stub] && !beaten;
        assign near[stub] = distance[stub*DISTANCE_W+:DISTANCE_W] <= {1'b0, z_win};
      end

      always @(*) begin
        pick_index = {PICK_W{1'b0}};
        best_distance = {DISTANCE_W{1'b0}};
        for (index = 0; index < N_LIST; index = index + 1) begin
          pick_index = pick_index | ({PICK_W{wins[index]}} & index[PICK_W-1:0]);
          best_distance  = best_distance | ({DISTANCE_W{wins[index]}} & distance[index*DISTANCE_W+:DISTANCE_W]);
        end
      end

      assign joined_next[layer] = |(wins & near);
      assign pick_next[layer*PICK_W+:PICK_W] = pick_index;
      assign best_next[layer*RESIDUAL_W+:RESIDUAL_W] = best_distance[RESIDUAL_W-1:0];
    end
  endgenerate

  reg [N_OUTER-1:0] joined8_reg;
  reg [N_OUTER*PICK_W-1:0] pick8_reg;
  reg [N_OUTER*RESIDUAL_W-1:0] best8_reg;
  reg [COT_W-1:0] cot8_reg;
  reg [Z_W-1:0] z08_reg;
  reg ok8_reg;

  always @(posedge clk) begin
    joined8_reg <= joined_next;
    pick8_reg <= pick_next;
    best8_reg <= best_next;
    cot8_reg <= cot7_reg;
    z08_reg <= z07_reg;
    ok8_reg <= ok7_reg;
  end

  // STAGE 8: LAYER COUNT AND RESIDUAL SUM
  localparam [LAYERS_W-1:0] SEED_LAYERS = 2;
  reg [LAYERS_W-1:0] layer_total;
  reg [RESIDUAL_SUM_W-1:0] residual_total;
  reg eligible_reg;
  reg [LAYERS_W-1:0] layers_reg;
  reg [RESIDUAL_W-1:0] residual_reg;
  reg [COT_W-1:0] cot_reg;
  reg [Z_W-1:0] z0_reg;
  reg [N_OUTER-1:0] joined_reg;
  reg [N_OUTER*PICK_W-1:0] pick_reg;

  always @(*) begin
    layer_total = SEED_LAYERS;
    residual_total = {RESIDUAL_SUM_W{1'b0}};
    for (outer = 0; outer < N_OUTER; outer = outer + 1) begin
      if (joined8_reg[outer]) begin
        layer_total = layer_total + 1'b1;
        residual_total = residual_total +
            {{(RESIDUAL_SUM_W - RESIDUAL_W) {1'b0}}, best8_reg[outer*RESIDUAL_W+:RESIDUAL_W]};
      end
    end
  end

  always @(posedge clk) begin
    eligible_reg <= ok8_reg && (layer_total >= cfg_min_layers);
    layers_reg   <= layer_total;
    if (residual_total > RESIDUAL_MAX) begin
      residual_reg <= {RESIDUAL_W{1'b1}};
    end else begin
      residual_reg <= residual_total[RESIDUAL_W-1:0];
    end
    cot_reg <= cot8_reg;
    z0_reg <= z08_reg;
    joined_reg <= joined8_reg;
    pick_reg <= pick8_reg;
  end

  assign eligible = eligible_reg;
  assign layers = layers_reg;
  assign residual = residual_reg;
  assign cot = cot_reg;
  assign z0 = z0_reg;
  assign joined = joined_reg;
  assign pick = pick_reg;

endmodule
