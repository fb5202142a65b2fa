// One view of the Kalman layer update, stages 1 to 13 in five stage modules.

module mtf_kf_view (
    clk,
    in_a,
    s2_a,
    s4_a,
    in_p,
    in_vr,
    in_x,
    s5_meas,
    s12_hit,
    s5_s,
    recip_y,
    recip_l,
    out_p,
    out_x,
    out_range_error,
    out_sat
);

  `include "mtf_defs.vh"

  parameter integer VAR_SHIFT = KF_VAR_SHIFT_RPHI;  // Vr = VR 2^VAR_SHIFT

  // WIDTHS
  localparam integer MANT_W = KF_FMANT_W;
  localparam integer EXP_W = KF_EXP_W + 2;  // transient exponents, no wrap
  localparam integer SH_W = 10;  // signed shift amounts
  localparam integer PV_W = KF_P_W + 2;
  localparam integer PVA_W = KF_P_W + 3;
  localparam integer NP_W = MANT_W + KF_VR_W;  // f(P) * Vr
  localparam integer G_W = MANT_W + 1;  // signed gain mantissa product
  localparam integer GY_W = G_W + KF_RECIP_W + 1;
  localparam integer NY_W = MANT_W + KF_RECIP_W;
  localparam integer L_W = $clog2(KF_S_W);

  // PORTS
  // The a values are those of this update in the cycle of the stage-2 and
  // stage-4 registers, and in_x arrives KF_X_LATE cycles after the rest.
  input wire clk;
  input wire [R_W-1:0] in_a;
  input wire [R_W-1:0] s2_a;
  input wire [R_W-1:0] s4_a;
  input wire [KF_PS_W-1:0] in_p;
  input wire [KF_VR_W-1:0] in_vr;
  input wire [KF_XS_W-1:0] in_x;
  input wire [PHI_W-1:0] s5_meas;  // phi, or z sign-extended
  input wire s12_hit;
  output wire [KF_S_W-1:0] s5_s;  // to the reciprocal
  input wire [KF_RECIP_W-1:0] recip_y;
  input wire [L_W-1:0] recip_l;
  output wire [KF_PS_W-1:0] out_p;
  output wire [KF_XS_W-1:0] out_x;  // passed through when s12_hit is low
  output wire out_range_error;
  output wire out_sat;

  // STAGE OUTPUTS
  wire [KF_P_W-1:0] s2_a1;
  wire [KF_P_W-1:0] s2_a2;
  wire [NP_W-1:0] s2_np11;
  wire [NP_W-1:0] s2_nq12;
  wire [NP_W-1:0] s2_np22;
  wire signed [EXP_W-1:0] s2_ep11;
  wire signed [EXP_W-1:0] s2_eq12;
  wire signed [EXP_W-1:0] s2_ep22;
  wire [MANT_W-1:0] s2_e1f;
  wire signed [EXP_W-1:0] s2_e1e;
  wire [MANT_W-1:0] s2_wf;
  wire signed [EXP_W-1:0] s2_we;
  wire [PV_W-1:0] s2_pv;
  wire [KF_P_W-1:0] s2_q12;
  wire [KF_P_W-1:0] s2_p22;
  wire signed [EXP_W-1:0] s2_de;
  wire [MANT_W-1:0] s2_df;
  wire [KF_P_W-1:0] s4_c;
  wire signed [PVA_W-1:0] s4_pva;
  wire [MANT_W-1:0] s4_m1;
  wire signed [EXP_W-1:0] s4_k1;
  wire s4_v1_neg;
  wire [MANT_W-1:0] s4_m2;
  wire signed [EXP_W-1:0] s4_k2;
  wire s4_v2_neg;
  wire [MANT_W-1:0] s4_e2f;
  wire signed [EXP_W-1:0] s4_e2e;
  wire [EXP_W+2*MANT_W-1:0] s4_n11;
  wire [EXP_W+2*MANT_W-1:0] s4_n12;
  wire [MANT_W-1:0] s4_np22f;
  wire signed [EXP_W-1:0] s4_np22e;
  wire [MANT_W-1:0] s4_wf;
  wire signed [EXP_W-1:0] s4_we;
  wire [MANT_W-1:0] s8_mr;
  wire signed [EXP_W-1:0] s8_kr;
  wire s8_res_neg;
  wire [MANT_W-1:0] s8_m1;
  wire [MANT_W-1:0] s8_m2;
  wire s8_neg1;
  wire s8_neg2;
  wire signed [EXP_W-1:0] s8_k1;
  wire signed [EXP_W-1:0] s8_k2;
  wire [MANT_W-1:0] s8_wf;
  wire signed [EXP_W-1:0] s8_we;
  wire [MANT_W-1:0] s8_n11f;
  wire signed [EXP_W-1:0] s8_n11e;
  wire [MANT_W-1:0] s8_n12f;
  wire signed [EXP_W-1:0] s8_n12e;
  wire [MANT_W-1:0] s8_n22f;
  wire signed [EXP_W-1:0] s8_n22e;
  wire [KF_X_W-1:0] s8_x1;
  wire [KF_X_W-1:0] s8_x2;
  wire [KF_CHI2_W-1:0] s8_chi2;
  wire s8_s_bad;
  wire signed [GY_W-1:0] s11_gy1;
  wire signed [GY_W-1:0] s11_gy2;
  wire [MANT_W+KF_RECIP_W-1:0] s11_gy3;
  wire [NY_W-1:0] s11_ny11;
  wire [NY_W-1:0] s11_ny12;
  wire [NY_W-1:0] s11_ny22;
  wire [NY_W-1:0] s11_wy;
  wire signed [SH_W-1:0] s11_sh1;
  wire signed [SH_W-1:0] s11_sh2;
  wire signed [SH_W-1:0] s11_sh3;
  wire signed [SH_W-1:0] s11_qs11;
  wire signed [SH_W-1:0] s11_qs12;
  wire signed [SH_W-1:0] s11_qs22;
  wire signed [SH_W-1:0] s11_de;
  wire [KF_X_W-1:0] s11_x1;
  wire [KF_X_W-1:0] s11_x2;
  wire [KF_CHI2_W-1:0] s11_chi2;
  wire s11_s_bad;
  wire [KF_X_W-1:0] s13_x1;
  wire [KF_X_W-1:0] s13_x2;
  wire [KF_CHI2_W-1:0] s13_chi2;
  wire [KF_P_W-1:0] s13_p11;
  wire [KF_P_W-1:0] s13_q12;
  wire [KF_P_W-1:0] s13_p22;
  wire [MANT_W-1:0] s13_df;
  wire [KF_EXP_W-1:0] s13_de;

  // STAGES 1 AND 2
  mtf_kf_view_product #(
      .VAR_SHIFT(VAR_SHIFT)
  ) u_product (
      .clk(clk),
      .in_a(in_a),
      .in_p(in_p),
      .in_vr(in_vr),
      .s2_a1(s2_a1),
      .s2_a2(s2_a2),
      .s2_np11(s2_np11),
      .s2_nq12(s2_nq12),
      .s2_np22(s2_np22),
      .s2_ep11(s2_ep11),
      .s2_eq12(s2_eq12),
      .s2_ep22(s2_ep22),
      .s2_e1f(s2_e1f),
      .s2_e1e(s2_e1e),
      .s2_wf(s2_wf),
      .s2_we(s2_we),
      .s2_pv(s2_pv),
      .s2_q12(s2_q12),
      .s2_p22(s2_p22),
      .s2_de(s2_de),
      .s2_df(s2_df)
  );

  // STAGES 3 AND 4
  mtf_kf_view_numerator #(
      .VAR_SHIFT(VAR_SHIFT)
  ) u_numerator (
      .clk(clk),
      .s2_a(s2_a),
      .s2_a1(s2_a1),
      .s2_a2(s2_a2),
      .s2_np11(s2_np11),
      .s2_nq12(s2_nq12),
      .s2_np22(s2_np22),
      .s2_ep11(s2_ep11),
      .s2_eq12(s2_eq12),
      .s2_ep22(s2_ep22),
      .s2_e1f(s2_e1f),
      .s2_e1e(s2_e1e),
      .s2_wf(s2_wf),
      .s2_we(s2_we),
      .s2_pv(s2_pv),
      .s2_q12(s2_q12),
      .s2_p22(s2_p22),
      .s2_de(s2_de),
      .s2_df(s2_df),
      .s4_c(s4_c),
      .s4_pva(s4_pva),
      .s4_m1(s4_m1),
      .s4_k1(s4_k1),
      .s4_v1_neg(s4_v1_neg),
      .s4_m2(s4_m2),
      .s4_k2(s4_k2),
      .s4_v2_neg(s4_v2_neg),
      .s4_e2f(s4_e2f),
      .s4_e2e(s4_e2e),
      .s4_n11(s4_n11),
      .s4_n12(s4_n12),
      .s4_np22f(s4_np22f),
      .s4_np22e(s4_np22e),
      .s4_wf(s4_wf),
      .s4_we(s4_we)
  );

  // STAGES 5 TO 8
  mtf_kf_view_residual u_residual (
      .clk(clk),
      .s4_a(s4_a),
      .in_x(in_x),
      .s5_meas(s5_meas),
      .s4_c(s4_c),
      .s4_pva(s4_pva),
      .s4_m1(s4_m1),
      .s4_k1(s4_k1),
      .s4_v1_neg(s4_v1_neg),
      .s4_m2(s4_m2),
      .s4_k2(s4_k2),
      .s4_v2_neg(s4_v2_neg),
      .s4_e2f(s4_e2f),
      .s4_e2e(s4_e2e),
      .s4_n11(s4_n11),
      .s4_n12(s4_n12),
      .s4_np22f(s4_np22f),
      .s4_np22e(s4_np22e),
      .s4_wf(s4_wf),
      .s4_we(s4_we),
      .s5_s(s5_s),
      .s8_mr(s8_mr),
      .s8_kr(s8_kr),
      .s8_res_neg(s8_res_neg),
      .s8_m1(s8_m1),
      .s8_m2(s8_m2),
      .s8_neg1(s8_neg1),
      .s8_neg2(s8_neg2),
      .s8_k1(s8_k1),
      .s8_k2(s8_k2),
      .s8_wf(s8_wf),
      .s8_we(s8_we),
      .s8_n11f(s8_n11f),
      .s8_n11e(s8_n11e),
      .s8_n12f(s8_n12f),
      .s8_n12e(s8_n12e),
      .s8_n22f(s8_n22f),
      .s8_n22e(s8_n22e),
      .s8_x1(s8_x1),
      .s8_x2(s8_x2),
      .s8_chi2(s8_chi2),
      .s8_s_bad(s8_s_bad)
  );

  // STAGES 9 TO 11
  mtf_kf_view_gain u_gain (
      .clk(clk),
      .recip_y(recip_y),
      .recip_l(recip_l),
      .s8_mr(s8_mr),
      .s8_kr(s8_kr),
      .s8_res_neg(s8_res_neg),
      .s8_m1(s8_m1),
      .s8_m2(s8_m2),
      .s8_neg1(s8_neg1),
      .s8_neg2(s8_neg2),
      .s8_k1(s8_k1),
      .s8_k2(s8_k2),
      .s8_wf(s8_wf),
      .s8_we(s8_we),
      .s8_n11f(s8_n11f),
      .s8_n11e(s8_n11e),
      .s8_n12f(s8_n12f),
      .s8_n12e(s8_n12e),
      .s8_n22f(s8_n22f),
      .s8_n22e(s8_n22e),
      .s8_x1(s8_x1),
      .s8_x2(s8_x2),
      .s8_chi2(s8_chi2),
      .s8_s_bad(s8_s_bad),
      .s11_gy1(s11_gy1),
      .s11_gy2(s11_gy2),
      .s11_gy3(s11_gy3),
      .s11_ny11(s11_ny11),
      .s11_ny12(s11_ny12),
      .s11_ny22(s11_ny22),
      .s11_wy(s11_wy),
      .s11_sh1(s11_sh1),
      .s11_sh2(s11_sh2),
      .s11_sh3(s11_sh3),
      .s11_qs11(s11_qs11),
      .s11_qs12(s11_qs12),
      .s11_qs22(s11_qs22),
      .s11_de(s11_de),
      .s11_x1(s11_x1),
      .s11_x2(s11_x2),
      .s11_chi2(s11_chi2),
      .s11_s_bad(s11_s_bad)
  );

  // STAGES 12 AND 13
  mtf_kf_view_state u_state (
      .clk(clk),
      .s12_hit(s12_hit),
      .s11_gy1(s11_gy1),
      .s11_gy2(s11_gy2),
      .s11_gy3(s11_gy3),
      .s11_ny11(s11_ny11),
      .s11_ny12(s11_ny12),
      .s11_ny22(s11_ny22),
      .s11_wy(s11_wy),
      .s11_sh1(s11_sh1),
      .s11_sh2(s11_sh2),
      .s11_sh3(s11_sh3),
      .s11_qs11(s11_qs11),
      .s11_qs12(s11_qs12),
      .s11_qs22(s11_qs22),
      .s11_de(s11_de),
      .s11_x1(s11_x1),
      .s11_x2(s11_x2),
      .s11_chi2(s11_chi2),
      .s11_s_bad(s11_s_bad),
      .s13_x1(s13_x1),
      .s13_x2(s13_x2),
      .s13_chi2(s13_chi2),
      .s13_p11(s13_p11),
      .s13_q12(s13_q12),
      .s13_p22(s13_p22),
      .s13_df(s13_df),
      .s13_de(s13_de),
      .s13_range_error(out_range_error),
      .s13_sat(out_sat)
  );

  // OUTPUTS
  assign out_p = {s13_de, s13_df, s13_p22, s13_q12, s13_p11};
  assign out_x = {s13_chi2, s13_x2, s13_x1};

endmodule
