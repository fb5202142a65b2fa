// Stages 5 to 8 of one view's Kalman update: S, the covariance numerators and the residual.

module mtf_kf_view_residual (
    clk,
    s4_a,
    in_x,
    s5_meas,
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
    s4_we,
    s5_s,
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
    s8_s_bad
);

  `include "mtf_defs.vh"
  `include "mtf_kf_update_func.vh"

  // WIDTHS
  localparam integer SPLIT = 17;  // partial products split at bit 17
  localparam integer XHI_W = KF_X_W - SPLIT;
  localparam integer PROD_W = R_W + SPLIT;  // a * low part
  localparam integer PVA_W = KF_P_W + 3;
  localparam integer MEAS_W = PHI_W + KF_X_FRAC;
  localparam integer B_W = KF_X_W + 2;
  localparam integer RESID_W = KF_X_W + 3;  // signed residual
  localparam [WIDE-1:0] HALF_A = 64'd1 << (KF_A_SHIFT - 1);

  // PORTS
  // in_x belongs to the update whose stage-4 registers are loaded, and
  // s5_meas is its measurement in the cycle of its stage-5 registers.
  input wire clk;
  input wire [R_W-1:0] s4_a;
  input wire [KF_XS_W-1:0] in_x;
  input wire [PHI_W-1:0] s5_meas;  // phi, or z sign-extended
  input wire [KF_P_W-1:0] s4_c;
  input signed [PVA_W-1:0] s4_pva;
  input wire [MANT_W-1:0] s4_m1;
  input signed [EXP_W-1:0] s4_k1;
  input wire s4_v1_neg;
  input wire [MANT_W-1:0] s4_m2;
  input signed [EXP_W-1:0] s4_k2;
  input wire s4_v2_neg;
  input wire [MANT_W-1:0] s4_e2f;
  input signed [EXP_W-1:0] s4_e2e;
  input wire [EXP_W+2*MANT_W-1:0] s4_n11;
  input wire [EXP_W+2*MANT_W-1:0] s4_n12;
  input wire [MANT_W-1:0] s4_np22f;
  input signed [EXP_W-1:0] s4_np22e;
  input wire [MANT_W-1:0] s4_wf;
  input signed [EXP_W-1:0] s4_we;
  output reg [KF_S_W-1:0] s5_s;
  output reg [MANT_W-1:0] s8_mr;
  output reg signed [EXP_W-1:0] s8_kr;
  output reg s8_res_neg;
  output wire [MANT_W-1:0] s8_m1;
  output wire [MANT_W-1:0] s8_m2;
  output wire s8_neg1;
  output wire s8_neg2;
  output signed [EXP_W-1:0] s8_k1;
  output signed [EXP_W-1:0] s8_k2;
  output wire [MANT_W-1:0] s8_wf;
  output signed [EXP_W-1:0] s8_we;
  output wire [MANT_W-1:0] s8_n11f;
  output signed [EXP_W-1:0] s8_n11e;
  output wire [MANT_W-1:0] s8_n12f;
  output signed [EXP_W-1:0] s8_n12e;
  output wire [MANT_W-1:0] s8_n22f;
  output signed [EXP_W-1:0] s8_n22e;
  output wire [KF_X_W-1:0] s8_x1;
  output wire [KF_X_W-1:0] s8_x2;
  output wire [KF_CHI2_W-1:0] s8_chi2;
  output wire s8_s_bad;

  // CARRIED VALUES
  // pipe[k] holds its value in the cycle of the stage-k registers
  reg [MANT_W-1:0] m1_pipe[5:8];
  reg [MANT_W-1:0] m2_pipe[5:8];
  reg neg1_pipe[5:8];
  reg neg2_pipe[5:8];
  reg signed [EXP_W-1:0] k1_pipe[5:8];
  reg signed [EXP_W-1:0] k2_pipe[5:8];
  reg [MANT_W-1:0] wf_pipe[5:8];
  reg signed [EXP_W-1:0] we_pipe[5:8];
  reg [MANT_W-1:0] n11f_pipe[6:8];
  reg signed [EXP_W-1:0] n11e_pipe[6:8];
  reg [MANT_W-1:0] n12f_pipe[6:8];
  reg signed [EXP_W-1:0] n12e_pipe[6:8];
  reg [MANT_W-1:0] n22f_pipe[7:8];
  reg signed [EXP_W-1:0] n22e_pipe[7:8];
  reg [KF_X_W-1:0] x1_pipe[5:8];
  reg [KF_X_W-1:0] x2_pipe[5:8];
  reg [KF_CHI2_W-1:0] chi2_pipe[5:8];
  reg s_bad_pipe[5:8];
  integer j;

  // STAGE 5
  // S, add N11 and N12, align N22, a x1 partial products (the x part enters)
  wire [KF_X_W-1:0] x1_in;
  wire [KF_X_W-1:0] x2_in;
  wire [KF_CHI2_W-1:0] chi2_in;
  wire signed [PVA_W-1:0] s_sum;
  reg [MANT_W:0] s5_n11_sum;
  reg signed [EXP_W-1:0] s5_n11_e;
  reg [MANT_W:0] s5_n12_sum;
  reg signed [EXP_W-1:0] s5_n12_e;
  reg [EXP_W+2*MANT_W-1:0] s5_n22;
  reg [PROD_W-1:0] s5_xa_lo;
  reg signed [R_W+XHI_W:0] s5_xa_hi;

  assign x1_in   = in_x[KF_XS_X1_LSB+:KF_X_W];
  assign x2_in   = in_x[KF_XS_X2_LSB+:KF_X_W];
  assign chi2_in = in_x[KF_XS_CHI2_LSB+:KF_CHI2_W];
  assign s_sum   = $signed({3'b000, s4_c}) + s4_pva;

  always @(posedge clk) begin
    s5_s <= s_sum[KF_S_W-1:0];
    s5_n11_sum <= {1'b0, s4_n11[2*MANT_W-1:MANT_W]} + {1'b0, s4_n11[MANT_W-1:0]};
    s5_n11_e <= s4_n11[EXP_W+2*MANT_W-1:2*MANT_W];
    s5_n12_sum <= {1'b0, s4_n12[2*MANT_W-1:MANT_W]} + {1'b0, s4_n12[MANT_W-1:0]};
    s5_n12_e <= s4_n12[EXP_W+2*MANT_W-1:2*MANT_W];
    s5_n22 <= align(s4_np22f, s4_np22e, s4_e2f, s4_e2e);
    s5_xa_lo <= s4_a * x1_in[SPLIT-1:0];
    s5_xa_hi <= $signed({1'b0, s4_a}) * $signed(x1_in[KF_X_W-1:SPLIT]);
  end

  always @(posedge clk) begin
    m1_pipe[5] <= s4_m1;
    m2_pipe[5] <= s4_m2;
    neg1_pipe[5] <= s4_v1_neg;
    neg2_pipe[5] <= s4_v2_neg;
    k1_pipe[5] <= s4_k1;
    k2_pipe[5] <= s4_k2;
    wf_pipe[5] <= s4_wf;
    we_pipe[5] <= s4_we;
    x1_pipe[5] <= x1_in;
    x2_pipe[5] <= x2_in;
    chi2_pipe[5] <= chi2_in;
    s_bad_pipe[5] <= (s_sum <= 0) || (s_sum[PVA_W-1:KF_S_W] != 0);
    for (j = 6; j <= 8; j = j + 1) begin
      m1_pipe[j] <= m1_pipe[j-1];
      m2_pipe[j] <= m2_pipe[j-1];
      neg1_pipe[j] <= neg1_pipe[j-1];
      neg2_pipe[j] <= neg2_pipe[j-1];
      k1_pipe[j] <= k1_pipe[j-1];
      k2_pipe[j] <= k2_pipe[j-1];
      wf_pipe[j] <= wf_pipe[j-1];
      we_pipe[j] <= we_pipe[j-1];
      x1_pipe[j] <= x1_pipe[j-1];
      x2_pipe[j] <= x2_pipe[j-1];
      chi2_pipe[j] <= chi2_pipe[j-1];
      s_bad_pipe[j] <= s_bad_pipe[j-1];
    end
    for (j = 7; j <= 8; j = j + 1) begin
      n11f_pipe[j] <= n11f_pipe[j-1];
      n11e_pipe[j] <= n11e_pipe[j-1];
      n12f_pipe[j] <= n12f_pipe[j-1];
      n12e_pipe[j] <= n12e_pipe[j-1];
    end
    n22f_pipe[8] <= n22f_pipe[7];
    n22e_pipe[8] <= n22e_pipe[7];
  end

  // STAGE 6
  // norm S in the reciprocal, norm N11 and N12, add N22, B, 16 m - x2
  wire [FLT_W-1:0] n11_norm;
  wire [FLT_W-1:0] n12_norm;
  wire signed [KF_X_W+R_W+2:0] b_sum;
  wire signed [MEAS_W-1:0] meas16;
  reg [MANT_W:0] s6_n22_sum;
  reg signed [EXP_W-1:0] s6_n22_e;
  reg signed [B_W-1:0] s6_b;
  reg signed [B_W-1:0] s6_mx;

  assign n11_norm = norm_u({{(NORM_W - MANT_W - 1) {1'b0}}, s5_n11_sum});
  assign n12_norm = norm_u({{(NORM_W - MANT_W - 1) {1'b0}}, s5_n12_sum});
  assign b_sum = $signed(
      {{2{s5_xa_hi[R_W+XHI_W]}}, s5_xa_hi, {SPLIT{1'b0}}}
  ) + $signed(
      {{(KF_X_W + R_W + 3 - PROD_W) {1'b0}}, s5_xa_lo}
  ) + $signed(
      HALF_A[KF_X_W+R_W+2:0]
  );
  assign meas16 = {s5_meas, {KF_X_FRAC{1'b0}}};

  always @(posedge clk) begin
    n11f_pipe[6] <= n11_norm[MANT_W-1:0];
    n11e_pipe[6] <= s5_n11_e + $signed(n11_norm[FLT_W-1:MANT_W]);
    n12f_pipe[6] <= n12_norm[MANT_W-1:0];
    n12e_pipe[6] <= s5_n12_e + $signed(n12_norm[FLT_W-1:MANT_W]);
    s6_n22_sum <= {1'b0, s5_n22[2*MANT_W-1:MANT_W]} + {1'b0, s5_n22[MANT_W-1:0]};
    s6_n22_e <= s5_n22[EXP_W+2*MANT_W-1:2*MANT_W];
    s6_b <= b_sum[KF_A_SHIFT+:B_W];
    s6_mx <= {{(B_W - MEAS_W) {meas16[MEAS_W-1]}}, meas16} -
        {{(B_W - KF_X_W) {x2_pipe[5][KF_X_W-1]}}, x2_pipe[5]};
  end

  // STAGE 7
  // table read in the reciprocal, norm N22, |res|
  wire [FLT_W-1:0] n22_norm;
  wire signed [RESID_W-1:0] res_pos;
  reg [RESID_W-2:0] s7_res;
  reg s7_res_neg;

  assign n22_norm = norm_u({{(NORM_W - MANT_W - 1) {1'b0}}, s6_n22_sum});
  assign res_pos  = $signed({s6_mx[B_W-1], s6_mx}) - $signed({s6_b[B_W-1], s6_b});

  always @(posedge clk) begin
    n22f_pipe[7] <= n22_norm[MANT_W-1:0];
    n22e_pipe[7] <= s6_n22_e + $signed(n22_norm[FLT_W-1:MANT_W]);
    s7_res <= res_pos[RESID_W-1] ? -res_pos[RESID_W-2:0] : res_pos[RESID_W-2:0];
    s7_res_neg <= res_pos[RESID_W-1];
  end

  // STAGE 8: norm of the residual
  wire [FLT_W-1:0] res_norm;

  assign res_norm = norm_u({{(NORM_W - RESID_W + 1) {1'b0}}, s7_res});

  always @(posedge clk) begin
    s8_mr <= res_norm[MANT_W-1:0];
    s8_kr <= res_norm[FLT_W-1:MANT_W];
    s8_res_neg <= s7_res_neg;
  end

  // OUTPUTS
  assign s8_m1 = m1_pipe[8];
  assign s8_m2 = m2_pipe[8];
  assign s8_neg1 = neg1_pipe[8];
  assign s8_neg2 = neg2_pipe[8];
  assign s8_k1 = k1_pipe[8];
  assign s8_k2 = k2_pipe[8];
  assign s8_wf = wf_pipe[8];
  assign s8_we = we_pipe[8];
  assign s8_n11f = n11f_pipe[8];
  assign s8_n11e = n11e_pipe[8];
  assign s8_n12f = n12f_pipe[8];
  assign s8_n12e = n12e_pipe[8];
  assign s8_n22f = n22f_pipe[8];
  assign s8_n22e = n22e_pipe[8];
  assign s8_x1 = x1_pipe[8];
  assign s8_x2 = x2_pipe[8];
  assign s8_chi2 = chi2_pipe[8];
  assign s8_s_bad = s_bad_pipe[8];

  // bits below the rounding point and above the result
  wire unused_bits;
  assign unused_bits = ^{b_sum[KF_X_W+R_W+2], b_sum[KF_A_SHIFT-1:0]};

endmodule
