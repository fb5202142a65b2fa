// Stages 9 to 11 of one view's Kalman update: gain products, products with 1/S and shift amounts.

module mtf_kf_view_gain (
    clk,
    recip_y,
    recip_l,
    s8_mr,
    s8_kr,
    s8_res_neg,
    s8_m1,
    s8_m2,
    s8_neg1,
    s8_neg2,
    s8_k1,
    s8_k2,
    s8_wf,
    s8_we,
    s8_n11f,
    s8_n11e,
    s8_n12f,
    s8_n12e,
    s8_n22f,
    s8_n22e,
    s8_x1,
    s8_x2,
    s8_chi2,
    s8_s_bad,
    s11_gy1,
    s11_gy2,
    s11_gy3,
    s11_ny11,
    s11_ny12,
    s11_ny22,
    s11_wy,
    s11_sh1,
    s11_sh2,
    s11_sh3,
    s11_qs11,
    s11_qs12,
    s11_qs22,
    s11_de,
    s11_x1,
    s11_x2,
    s11_chi2,
    s11_s_bad
);

  `include "mtf_defs.vh"
  `include "mtf_kf_update_func.vh"

  // WIDTHS
  localparam integer MPROD_W = 2 * MANT_W;
  localparam integer G_W = MANT_W + 1;  // signed gain mantissa product
  localparam integer GY_W = G_W + KF_RECIP_W + 1;
  localparam integer NY_W = MANT_W + KF_RECIP_W;
  localparam integer L_W = $clog2(KF_S_W);
  localparam signed [SH_W-1:0] ONE_SH = 1;
  localparam signed [SH_W-1:0] CHI2_SH = KF_CHI2_FRAC[SH_W-1:0];
  localparam signed [SH_W-1:0] RECIP_SH = KF_RECIP_W[SH_W-1:0];  // 1/S = y 2^-(L + 17)
  localparam [WIDE-1:0] HALF_G = 64'd1 << (KF_PROD_SHIFT - 1);

  // PORTS
  input wire clk;
  input wire [KF_RECIP_W-1:0] recip_y;  // 1/S of the update in stage 10
  input wire [L_W-1:0] recip_l;
  input wire [MANT_W-1:0] s8_mr;
  input signed [EXP_W-1:0] s8_kr;
  input wire s8_res_neg;
  input wire [MANT_W-1:0] s8_m1;
  input wire [MANT_W-1:0] s8_m2;
  input wire s8_neg1;
  input wire s8_neg2;
  input signed [EXP_W-1:0] s8_k1;
  input signed [EXP_W-1:0] s8_k2;
  input wire [MANT_W-1:0] s8_wf;
  input signed [EXP_W-1:0] s8_we;
  input wire [MANT_W-1:0] s8_n11f;
  input signed [EXP_W-1:0] s8_n11e;
  input wire [MANT_W-1:0] s8_n12f;
  input signed [EXP_W-1:0] s8_n12e;
  input wire [MANT_W-1:0] s8_n22f;
  input signed [EXP_W-1:0] s8_n22e;
  input wire [KF_X_W-1:0] s8_x1;
  input wire [KF_X_W-1:0] s8_x2;
  input wire [KF_CHI2_W-1:0] s8_chi2;
  input wire s8_s_bad;
  output reg signed [GY_W-1:0] s11_gy1;
  output reg signed [GY_W-1:0] s11_gy2;
  output reg [MANT_W+KF_RECIP_W-1:0] s11_gy3;
  output reg [NY_W-1:0] s11_ny11;
  output reg [NY_W-1:0] s11_ny12;
  output reg [NY_W-1:0] s11_ny22;
  output reg [NY_W-1:0] s11_wy;
  output reg signed [SH_W-1:0] s11_sh1;
  output reg signed [SH_W-1:0] s11_sh2;
  output reg signed [SH_W-1:0] s11_sh3;
  output reg signed [SH_W-1:0] s11_qs11;
  output reg signed [SH_W-1:0] s11_qs12;
  output reg signed [SH_W-1:0] s11_qs22;
  output reg signed [SH_W-1:0] s11_de;
  output wire [KF_X_W-1:0] s11_x1;
  output wire [KF_X_W-1:0] s11_x2;
  output wire [KF_CHI2_W-1:0] s11_chi2;
  output wire s11_s_bad;

  // CARRIED VALUES
  // pipe[k] holds its value in the cycle of the stage-k registers
  reg signed [EXP_W-1:0] k1_pipe[9:10];
  reg signed [EXP_W-1:0] k2_pipe[9:10];
  reg [MANT_W-1:0] wf_pipe[9:10];
  reg signed [EXP_W-1:0] we_pipe[9:10];
  reg [MANT_W-1:0] n11f_pipe[9:10];
  reg signed [EXP_W-1:0] n11e_pipe[9:10];
  reg [MANT_W-1:0] n12f_pipe[9:10];
  reg signed [EXP_W-1:0] n12e_pipe[9:10];
  reg [MANT_W-1:0] n22f_pipe[9:10];
  reg signed [EXP_W-1:0] n22e_pipe[9:10];
  reg [KF_X_W-1:0] x1_pipe[9:11];
  reg [KF_X_W-1:0] x2_pipe[9:11];
  reg [KF_CHI2_W-1:0] chi2_pipe[9:11];
  reg s_bad_pipe[9:11];
  integer j;

  always @(posedge clk) begin
    k1_pipe[9] <= s8_k1;
    k2_pipe[9] <= s8_k2;
    wf_pipe[9] <= s8_wf;
    we_pipe[9] <= s8_we;
    n11f_pipe[9] <= s8_n11f;
    n11e_pipe[9] <= s8_n11e;
    n12f_pipe[9] <= s8_n12f;
    n12e_pipe[9] <= s8_n12e;
    n22f_pipe[9] <= s8_n22f;
    n22e_pipe[9] <= s8_n22e;
    x1_pipe[9] <= s8_x1;
    x2_pipe[9] <= s8_x2;
    chi2_pipe[9] <= s8_chi2;
    s_bad_pipe[9] <= s8_s_bad;
    k1_pipe[10] <= k1_pipe[9];
    k2_pipe[10] <= k2_pipe[9];
    wf_pipe[10] <= wf_pipe[9];
    we_pipe[10] <= we_pipe[9];
    n11f_pipe[10] <= n11f_pipe[9];
    n11e_pipe[10] <= n11e_pipe[9];
    n12f_pipe[10] <= n12f_pipe[9];
    n12e_pipe[10] <= n12e_pipe[9];
    n22f_pipe[10] <= n22f_pipe[9];
    n22e_pipe[10] <= n22e_pipe[9];
    for (j = 10; j <= 11; j = j + 1) begin
      x1_pipe[j] <= x1_pipe[j-1];
      x2_pipe[j] <= x2_pipe[j-1];
      chi2_pipe[j] <= chi2_pipe[j-1];
      s_bad_pipe[j] <= s_bad_pipe[j-1];
    end
  end

  // STAGE 9: mantissa products
  reg [MPROD_W-1:0] s9_g1p;
  reg s9_g1_neg;
  reg [MPROD_W-1:0] s9_g2p;
  reg s9_g2_neg;
  reg [MPROD_W-1:0] s9_g3p;
  reg signed [EXP_W-1:0] s9_kr;

  always @(posedge clk) begin
    s9_g1p <= s8_m1 * s8_mr;
    s9_g1_neg <= s8_neg1 ^ s8_res_neg;
    s9_g2p <= s8_m2 * s8_mr;
    s9_g2_neg <= s8_neg2 ^ s8_res_neg;
    s9_g3p <= s8_mr * s8_mr;
    s9_kr <= s8_kr;
  end

  // STAGE 10: round the gain products
  // The sign is applied by inverting and adding one along with the
  // rounding constant.
  wire signed [MPROD_W+1:0] g1_sum;
  wire signed [MPROD_W+1:0] g2_sum;
  wire [MPROD_W:0] g3_sum;
  reg signed [G_W-1:0] s10_g1;
  reg signed [G_W-1:0] s10_g2;
  reg [MANT_W-1:0] s10_g3;
  reg signed [EXP_W-1:0] s10_kr;

  assign g1_sum = $signed(
      {2'b00, s9_g1p} ^ {(MPROD_W + 2) {s9_g1_neg}}
  ) + $signed(
      {{(MPROD_W + 1) {1'b0}}, s9_g1_neg}
  ) + $signed(
      HALF_G[MPROD_W+1:0]
  );
  assign g2_sum = $signed(
      {2'b00, s9_g2p} ^ {(MPROD_W + 2) {s9_g2_neg}}
  ) + $signed(
      {{(MPROD_W + 1) {1'b0}}, s9_g2_neg}
  ) + $signed(
      HALF_G[MPROD_W+1:0]
  );
  assign g3_sum = {1'b0, s9_g3p} + HALF_G[MPROD_W:0];

  always @(posedge clk) begin
    s10_g1 <= g1_sum[KF_PROD_SHIFT+:G_W];
    s10_g2 <= g2_sum[KF_PROD_SHIFT+:G_W];
    s10_g3 <= g3_sum[KF_PROD_SHIFT+:MANT_W];
    s10_kr <= s9_kr;
  end

  // STAGE 11: products with y, shift amounts
  // x' = (2 x + gy 2^(1 - n) + [n >= 1]) >>> 1 is x + round(gy, n).
  wire [KF_RECIP_W-1:0] y;
  wire signed [SH_W-1:0] l_ext;

  assign y = recip_y;
  assign l_ext = $signed({{(SH_W - L_W) {1'b0}}, recip_l});

  always @(posedge clk) begin
    s11_gy1  <= s10_g1 * $signed({1'b0, y});
    s11_gy2  <= s10_g2 * $signed({1'b0, y});
    s11_gy3  <= s10_g3 * y;
    s11_ny11 <= n11f_pipe[10] * y;
    s11_ny12 <= n12f_pipe[10] * y;
    s11_ny22 <= n22f_pipe[10] * y;
    s11_wy   <= wf_pipe[10] * y;
    s11_sh1  <= ONE_SH - l_ext + ext_sh(k1_pipe[10]) + ext_sh(s10_kr);
    s11_sh2  <= ONE_SH - l_ext + ext_sh(k2_pipe[10]) + ext_sh(s10_kr);
    s11_sh3  <= ONE_SH - l_ext + ext_sh(s10_kr) + ext_sh(s10_kr) + CHI2_SH;
    s11_qs11 <= l_ext + RECIP_SH - ext_sh(n11e_pipe[10]);
    s11_qs12 <= l_ext + RECIP_SH - ext_sh(n12e_pipe[10]);
    s11_qs22 <= l_ext + RECIP_SH - ext_sh(n22e_pipe[10]);
    s11_de   <= ext_sh(we_pipe[10]) - l_ext - RECIP_SH;
  end

  // OUTPUTS
  assign s11_x1 = x1_pipe[11];
  assign s11_x2 = x2_pipe[11];
  assign s11_chi2 = chi2_pipe[11];
  assign s11_s_bad = s_bad_pipe[11];

  // bits below the rounding points and above the results
  wire unused_bits;
  assign unused_bits = ^{
    g1_sum[MPROD_W+1],
    g1_sum[KF_PROD_SHIFT-1:0],
    g2_sum[MPROD_W+1],
    g2_sum[KF_PROD_SHIFT-1:0],
    g3_sum[MPROD_W],
    g3_sum[KF_PROD_SHIFT-1:0]
  };

endmodule
