// Stages 3 and 4 of one view's Kalman update: P h, a^2 P11 and the covariance numerators.

module mtf_kf_view_numerator (
    clk,
    s2_a,
    s2_a1,
    s2_a2,
    s2_np11,
    s2_nq12,
    s2_np22,
    s2_ep11,
    s2_eq12,
    s2_ep22,
    s2_e1f,
    s2_e1e,
    s2_wf,
    s2_we,
    s2_pv,
    s2_q12,
    s2_p22,
    s2_de,
    s2_df,
    s4_c,
    s4_pva,
    s4_m1,
    s4_k1,
    s4_v1_neg,
    s4_m2,
    s4_k2,
    s4_v2_neg,
    s4_e2f,
    s4_e2e,
    s4_n11,
    s4_n12,
    s4_np22f,
    s4_np22e,
    s4_wf,
    s4_we
);

  `include "mtf_defs.vh"
  `include "mtf_kf_update_func.vh"

  parameter integer VAR_SHIFT = KF_VAR_SHIFT_RPHI;

  // WIDTHS
  localparam integer SPLIT = 17;  // partial products split at bit 17
  localparam integer PHI_PART_W = KF_P_W - SPLIT;
  localparam integer PROD_W = R_W + SPLIT;  // a * low part
  localparam integer PV_W = KF_P_W + 2;
  localparam integer PVA_W = KF_P_W + 3;
  localparam integer V1_W = KF_P_W + 1;  // |v1|, |v2|
  localparam integer NP_W = MANT_W + KF_VR_W;  // f(P) * Vr
  localparam [WIDE-1:0] HALF_A = 64'd1 << (KF_A_SHIFT - 1);

  // PORTS
  input wire clk;
  input wire [R_W-1:0] s2_a;
  input wire [KF_P_W-1:0] s2_a1;
  input wire [KF_P_W-1:0] s2_a2;
  input wire [NP_W-1:0] s2_np11;
  input wire [NP_W-1:0] s2_nq12;
  input wire [NP_W-1:0] s2_np22;
  input signed [EXP_W-1:0] s2_ep11;
  input signed [EXP_W-1:0] s2_eq12;
  input signed [EXP_W-1:0] s2_ep22;
  input wire [MANT_W-1:0] s2_e1f;
  input signed [EXP_W-1:0] s2_e1e;
  input wire [MANT_W-1:0] s2_wf;
  input signed [EXP_W-1:0] s2_we;
  input wire [PV_W-1:0] s2_pv;
  input wire [KF_P_W-1:0] s2_q12;
  input wire [KF_P_W-1:0] s2_p22;
  input signed [EXP_W-1:0] s2_de;
  input wire [MANT_W-1:0] s2_df;
  output reg [KF_P_W-1:0] s4_c;
  output reg signed [PVA_W-1:0] s4_pva;
  output reg [MANT_W-1:0] s4_m1;
  output reg signed [EXP_W-1:0] s4_k1;
  output reg s4_v1_neg;
  output reg [MANT_W-1:0] s4_m2;
  output reg signed [EXP_W-1:0] s4_k2;
  output reg s4_v2_neg;
  output reg [MANT_W-1:0] s4_e2f;
  output reg signed [EXP_W-1:0] s4_e2e;
  output reg [EXP_W+2*MANT_W-1:0] s4_n11;
  output reg [EXP_W+2*MANT_W-1:0] s4_n12;
  output reg [MANT_W-1:0] s4_np22f;
  output reg signed [EXP_W-1:0] s4_np22e;
  output reg [MANT_W-1:0] s4_wf;
  output reg signed [EXP_W-1:0] s4_we;

  // STAGE 3
  // |v1|, |v2|, a A1 partial products, P22 + V - 2 A2, norm of f(P) Vr, f(E1) a
  wire signed [V1_W:0] v1_pos;
  wire signed [V1_W:0] v2_pos;
  wire [FLT_W-1:0] np11_norm;
  wire [FLT_W-1:0] nq12_norm;
  wire [FLT_W-1:0] np22_norm;
  reg [V1_W-1:0] s3_v1;
  reg s3_v1_neg;
  reg [V1_W-1:0] s3_v2;
  reg s3_v2_neg;
  reg [PROD_W-1:0] s3_aa_lo;
  reg [R_W+PHI_PART_W-1:0] s3_aa_hi;
  reg signed [PVA_W-1:0] s3_pva;
  reg [MANT_W-1:0] s3_np11f;
  reg signed [EXP_W-1:0] s3_np11e;
  reg [MANT_W-1:0] s3_nq12f;
  reg signed [EXP_W-1:0] s3_nq12e;
  reg [MANT_W-1:0] s3_np22f;
  reg signed [EXP_W-1:0] s3_np22e;
  reg [MANT_W+R_W-1:0] s3_e2p;
  reg [MANT_W-1:0] s3_e1f;
  reg signed [EXP_W-1:0] s3_e1e;
  reg [MANT_W-1:0] s3_wf;
  reg signed [EXP_W-1:0] s3_we;
  reg signed [EXP_W-1:0] s3_de;
  reg [MANT_W-1:0] s3_df;

  assign v1_pos = $signed({2'b00, s2_a1}) - $signed({2'b00, s2_q12});
  assign v2_pos = $signed({2'b00, s2_p22}) - $signed({2'b00, s2_a2});
  assign np11_norm = norm_u({{(NORM_W - NP_W) {1'b0}}, s2_np11});
  assign nq12_norm = norm_u({{(NORM_W - NP_W) {1'b0}}, s2_nq12});
  assign np22_norm = norm_u({{(NORM_W - NP_W) {1'b0}}, s2_np22});

  always @(posedge clk) begin
    s3_v1 <= v1_pos[V1_W] ? s2_q12 - s2_a1 : v1_pos[V1_W-1:0];
    s3_v1_neg <= v1_pos[V1_W];
    s3_v2 <= v2_pos[V1_W] ? s2_a2 - s2_p22 : v2_pos[V1_W-1:0];
    s3_v2_neg <= v2_pos[V1_W];
    s3_aa_lo <= s2_a * s2_a1[SPLIT-1:0];
    s3_aa_hi <= s2_a * s2_a1[KF_P_W-1:SPLIT];
    s3_pva <= $signed({1'b0, s2_pv}) - $signed({2'b00, s2_a2, 1'b0});
    s3_np11f <= np11_norm[MANT_W-1:0];
    s3_np11e <= s2_ep11 + $signed(np11_norm[FLT_W-1:MANT_W]) + VAR_SHIFT[EXP_W-1:0];
    s3_nq12f <= nq12_norm[MANT_W-1:0];
    s3_nq12e <= s2_eq12 + $signed(nq12_norm[FLT_W-1:MANT_W]) + VAR_SHIFT[EXP_W-1:0];
    s3_np22f <= np22_norm[MANT_W-1:0];
    s3_np22e <= s2_ep22 + $signed(np22_norm[FLT_W-1:MANT_W]) + VAR_SHIFT[EXP_W-1:0];
    s3_e2p <= s2_e1f * s2_a;
    s3_e1f <= s2_e1f;
    s3_e1e <= s2_e1e;
    s3_wf <= s2_wf;
    s3_we <= s2_we;
    s3_de <= s2_de;
    s3_df <= s2_df;
  end

  // STAGE 4
  // C, norm of v1 and v2, E2 = E1 a 2^-16, align N11 and N12
  wire [KF_P_W+R_W+1:0] c_sum;
  wire [FLT_W-1:0] v1_norm;
  wire [FLT_W-1:0] v2_norm;
  wire [FLT_W-1:0] e2_norm;
  wire [EXP_W+2*MANT_W-1:0] n11_align;
  wire [EXP_W+2*MANT_W-1:0] n12_align;

  assign c_sum = {2'b00, s3_aa_hi, {SPLIT{1'b0}}} +
      {{(KF_P_W - SPLIT + 2) {1'b0}}, s3_aa_lo} + HALF_A[KF_P_W+R_W+1:0];
  assign v1_norm = norm_u({{(NORM_W - V1_W) {1'b0}}, s3_v1});
  assign v2_norm = norm_u({{(NORM_W - V1_W) {1'b0}}, s3_v2});
  assign e2_norm = norm_u({{(NORM_W - MANT_W - R_W) {1'b0}}, s3_e2p});
  assign n11_align = align(s3_np11f, s3_np11e, s3_df, s3_de);
  assign n12_align = align(s3_nq12f, s3_nq12e, s3_e1f, s3_e1e);

  always @(posedge clk) begin
    s4_c <= c_sum[KF_A_SHIFT+:KF_P_W];
    s4_pva <= s3_pva;
    s4_m1 <= v1_norm[MANT_W-1:0];
    s4_k1 <= v1_norm[FLT_W-1:MANT_W];
    s4_v1_neg <= s3_v1_neg;
    s4_m2 <= v2_norm[MANT_W-1:0];
    s4_k2 <= v2_norm[FLT_W-1:MANT_W];
    s4_v2_neg <= s3_v2_neg;
    s4_e2f <= e2_norm[MANT_W-1:0];
    s4_e2e <= s3_e1e + $signed(e2_norm[FLT_W-1:MANT_W]) - KF_A_SHIFT[EXP_W-1:0];
    s4_n11 <= n11_align;
    s4_n12 <= n12_align;
    s4_np22f <= s3_np22f;
    s4_np22e <= s3_np22e;
    s4_wf <= s3_wf;
    s4_we <= s3_we;
  end

  // bits below the rounding point and above the result
  wire unused_bits;
  assign unused_bits = ^{c_sum[KF_P_W+R_W+1:KF_P_W+KF_A_SHIFT], c_sum[KF_A_SHIFT-1:0]};

endmodule
