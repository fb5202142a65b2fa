// Stages 12 and 13 of one view's Kalman update: scaled gains and the new state and covariance.

module mtf_kf_view_state (
    clk,
    s12_hit,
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
    s11_s_bad,
    s13_x1,
    s13_x2,
    s13_chi2,
    s13_p11,
    s13_q12,
    s13_p22,
    s13_df,
    s13_de,
    s13_range_error,
    s13_sat
);

  `include "mtf_defs.vh"
  `include "mtf_kf_update_func.vh"

  // WIDTHS
  localparam integer G_W = MANT_W + 1;  // signed gain mantissa product
  localparam integer GY_W = G_W + KF_RECIP_W + 1;
  localparam integer NY_W = MANT_W + KF_RECIP_W;
  localparam integer Z_CLAMP_W = KF_X_W + 3;  // 2 x + z keeps the saturation outcome
  localparam integer CHI2_CLAMP_W = KF_CHI2_W + 2;
  localparam integer Q_W = KF_P_W + 1;
  localparam signed [SH_W-1:0] EXP_MAX = (1 << (KF_EXP_W - 1)) - 1;
  localparam signed [SH_W-1:0] EXP_MIN = -(1 << (KF_EXP_W - 1));
  localparam signed [KF_X_W+4:0] X_MAX = (1 << (KF_X_W - 1)) - 1;
  localparam signed [KF_X_W+4:0] X_MIN = -(1 << (KF_X_W - 1));

  // PORTS
  input wire clk;
  input wire s12_hit;  // the update in stage 12 has a stub
  input signed [GY_W-1:0] s11_gy1;
  input signed [GY_W-1:0] s11_gy2;
  input wire [MANT_W+KF_RECIP_W-1:0] s11_gy3;
  input wire [NY_W-1:0] s11_ny11;
  input wire [NY_W-1:0] s11_ny12;
  input wire [NY_W-1:0] s11_ny22;
  input wire [NY_W-1:0] s11_wy;
  input signed [SH_W-1:0] s11_sh1;
  input signed [SH_W-1:0] s11_sh2;
  input signed [SH_W-1:0] s11_sh3;
  input signed [SH_W-1:0] s11_qs11;
  input signed [SH_W-1:0] s11_qs12;
  input signed [SH_W-1:0] s11_qs22;
  input signed [SH_W-1:0] s11_de;
  input wire [KF_X_W-1:0] s11_x1;
  input wire [KF_X_W-1:0] s11_x2;
  input wire [KF_CHI2_W-1:0] s11_chi2;
  input wire s11_s_bad;
  output reg [KF_X_W-1:0] s13_x1;
  output reg [KF_X_W-1:0] s13_x2;
  output reg [KF_CHI2_W-1:0] s13_chi2;
  output reg [KF_P_W-1:0] s13_p11;
  output reg [KF_P_W-1:0] s13_q12;
  output reg [KF_P_W-1:0] s13_p22;
  output reg [MANT_W-1:0] s13_df;
  output reg [KF_EXP_W-1:0] s13_de;
  output reg s13_range_error;
  output reg s13_sat;  // x clamped by this update

  // STAGE 12: shifts by the L-dependent amounts, norm of W y
  wire [WIDE-1:0] z1_wide;
  wire [WIDE-1:0] z2_wide;
  wire [WIDE-1:0] z3_wide;
  wire [WIDE-1:0] q11_wide;
  wire [WIDE-1:0] q12_wide;
  wire [WIDE-1:0] q22_wide;
  wire [FLT_W-1:0] wy_norm;
  reg signed [Z_CLAMP_W-1:0] s12_z1;
  reg signed [Z_CLAMP_W-1:0] s12_z2;
  reg [CHI2_CLAMP_W-1:0] s12_z3;
  reg s12_c1;
  reg s12_c2;
  reg s12_c3;
  reg [Q_W-1:0] s12_q11;
  reg [Q_W-1:0] s12_q12;
  reg [Q_W-1:0] s12_q22;
  reg [MANT_W-1:0] s12_df;
  reg signed [SH_W-1:0] s12_de;
  reg [KF_X_W-1:0] s12_x1;
  reg [KF_X_W-1:0] s12_x2;
  reg [KF_CHI2_W-1:0] s12_chi2;
  reg s12_s_bad;

  assign z1_wide = shift_clamp({{(WIDE - GY_W) {s11_gy1[GY_W-1]}}, s11_gy1}, s11_sh1, Z_CLAMP_W);
  assign z2_wide = shift_clamp({{(WIDE - GY_W) {s11_gy2[GY_W-1]}}, s11_gy2}, s11_sh2, Z_CLAMP_W);
  assign z3_wide = shift_clamp(
      {{(WIDE - MANT_W - KF_RECIP_W) {1'b0}}, s11_gy3}, s11_sh3, CHI2_CLAMP_W + 1
  );
  assign q11_wide = shift_clamp({{(WIDE - NY_W) {1'b0}}, s11_ny11}, -s11_qs11, Q_W + 1);
  assign q12_wide = shift_clamp({{(WIDE - NY_W) {1'b0}}, s11_ny12}, -s11_qs12, Q_W + 1);
  assign q22_wide = shift_clamp({{(WIDE - NY_W) {1'b0}}, s11_ny22}, -s11_qs22, Q_W + 1);
  assign wy_norm = norm_u({{(NORM_W - NY_W) {1'b0}}, s11_wy});

  always @(posedge clk) begin
    s12_z1    <= z1_wide[Z_CLAMP_W-1:0];
    s12_z2    <= z2_wide[Z_CLAMP_W-1:0];
    s12_z3    <= z3_wide[CHI2_CLAMP_W-1:0];
    s12_c1    <= (s11_sh1 <= 0);
    s12_c2    <= (s11_sh2 <= 0);
    s12_c3    <= (s11_sh3 <= 0);
    s12_q11   <= q11_wide[Q_W-1:0];
    s12_q12   <= q12_wide[Q_W-1:0];
    s12_q22   <= q22_wide[Q_W-1:0];
    s12_df    <= wy_norm[MANT_W-1:0];
    s12_de    <= s11_de + ext_sh(wy_norm[FLT_W-1:MANT_W]);
    s12_x1    <= s11_x1;
    s12_x2    <= s11_x2;
    s12_chi2  <= s11_chi2;
    s12_s_bad <= s11_s_bad;
  end

  // STAGE 13: new state with saturation and covariance margins
  wire signed [Z_CLAMP_W+1:0] x1_sum;
  wire signed [Z_CLAMP_W+1:0] x2_sum;
  wire [CHI2_CLAMP_W+1:0] chi2_sum;
  wire [Q_W+1:0] p11_sum;
  wire [Q_W+1:0] p22_sum;
  wire signed [Q_W+1:0] q12_diff;
  wire x1_high;
  wire x1_low;
  wire x2_high;
  wire x2_low;
  wire update;
  wire x_sat;  // observed by the bound covariance checker

  assign x1_sum = ($signed(
      {{4{s12_x1[KF_X_W-1]}}, s12_x1, 1'b0}
  ) + $signed(
      {{2{s12_z1[Z_CLAMP_W-1]}}, s12_z1}
  ) + $signed(
      {{(Z_CLAMP_W + 1) {1'b0}}, s12_c1}
  )) >>> 1;
  assign x2_sum = ($signed(
      {{4{s12_x2[KF_X_W-1]}}, s12_x2, 1'b0}
  ) + $signed(
      {{2{s12_z2[Z_CLAMP_W-1]}}, s12_z2}
  ) + $signed(
      {{(Z_CLAMP_W + 1) {1'b0}}, s12_c2}
  )) >>> 1;
  assign chi2_sum = ({{(CHI2_CLAMP_W - KF_CHI2_W + 1) {1'b0}}, s12_chi2, 1'b0} +
                     {2'b00, s12_z3} + {{(CHI2_CLAMP_W + 1) {1'b0}}, s12_c3}) >> 1;
  assign x1_high = (x1_sum > X_MAX);
  assign x1_low = (x1_sum < X_MIN);
  assign x2_high = (x2_sum > X_MAX);
  assign x2_low = (x2_sum < X_MIN);
  assign p11_sum = {1'b0, s12_q11} + {1'b0, s12_q11 >> KF_MARGIN_SHIFT} + 2;
  assign p22_sum = {1'b0, s12_q22} + {1'b0, s12_q22 >> KF_MARGIN_SHIFT} + 2;
  assign q12_diff = $signed({1'b0, s12_q12}) - $signed({1'b0, s12_q12 >> KF_MARGIN_SHIFT}) - 1;
  assign update = s12_hit;
  assign x_sat = update && (x1_high || x1_low || x2_high || x2_low);

  always @(posedge clk) begin
    if (update) begin
      s13_x1   <= x1_high ? X_MAX[KF_X_W-1:0] : x1_low ? X_MIN[KF_X_W-1:0] : x1_sum[KF_X_W-1:0];
      s13_x2   <= x2_high ? X_MAX[KF_X_W-1:0] : x2_low ? X_MIN[KF_X_W-1:0] : x2_sum[KF_X_W-1:0];
      s13_chi2 <= (chi2_sum >> KF_CHI2_W != 0) ? {KF_CHI2_W{1'b1}} : chi2_sum[KF_CHI2_W-1:0];
    end else begin
      s13_x1   <= s12_x1;
      s13_x2   <= s12_x2;
      s13_chi2 <= s12_chi2;
    end
    s13_p11 <= (p11_sum >> KF_P_W != 0) ? {KF_P_W{1'b1}} : p11_sum[KF_P_W-1:0];
    s13_p22 <= (p22_sum >> KF_P_W != 0) ? {KF_P_W{1'b1}} : p22_sum[KF_P_W-1:0];
    s13_q12 <= q12_diff[Q_W+1] ? {KF_P_W{1'b0}} :
        (q12_diff >>> KF_P_W != 0) ? {KF_P_W{1'b1}} : q12_diff[KF_P_W-1:0];
    s13_df <= s12_df;
    s13_de <= s12_de[KF_EXP_W-1:0];
    // every clamp below lies outside the range the arithmetic guarantees
    s13_range_error <= update && (s12_s_bad || (p11_sum >> KF_P_W != 0) ||
        (p22_sum >> KF_P_W != 0) || (!q12_diff[Q_W+1] && (q12_diff >>> KF_P_W != 0)) ||
        (s12_de > EXP_MAX) || (s12_de < EXP_MIN));
    s13_sat <= x_sat;
  end

  // bits above the clamps
  wire unused_bits;
  assign unused_bits = ^{
    z1_wide[WIDE-1:Z_CLAMP_W],
    z2_wide[WIDE-1:Z_CLAMP_W],
    z3_wide[WIDE-1:CHI2_CLAMP_W],
    q11_wide[WIDE-1:Q_W],
    q12_wide[WIDE-1:Q_W],
    q22_wide[WIDE-1:Q_W]
  };

endmodule
