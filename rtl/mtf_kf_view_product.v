// Stages 1 and 2 of one view's Kalman update: products of P with a and with Vr.

module mtf_kf_view_product (
    clk,
    in_a,
    in_p,
    in_vr,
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
    s2_df
);

  `include "mtf_defs.vh"
  `include "mtf_kf_update_func.vh"

  parameter integer VAR_SHIFT = KF_VAR_SHIFT_RPHI;

  // WIDTHS
  localparam integer SPLIT = 17;  // partial products split at bit 17
  localparam integer PHI_PART_W = KF_P_W - SPLIT;
  localparam integer PROD_W = R_W + SPLIT;  // a * low part
  localparam integer PV_W = KF_P_W + 2;
  localparam integer NP_W = MANT_W + KF_VR_W;  // f(P) * Vr
  localparam [WIDE-1:0] HALF_A = 64'd1 << (KF_A_SHIFT - 1);

  // PORTS
  input wire clk;
  input wire [R_W-1:0] in_a;
  input wire [KF_PS_W-1:0] in_p;
  input wire [KF_VR_W-1:0] in_vr;
  output reg [KF_P_W-1:0] s2_a1;
  output reg [KF_P_W-1:0] s2_a2;
  output reg [NP_W-1:0] s2_np11;
  output reg [NP_W-1:0] s2_nq12;
  output reg [NP_W-1:0] s2_np22;
  output reg signed [EXP_W-1:0] s2_ep11;
  output reg signed [EXP_W-1:0] s2_eq12;
  output reg signed [EXP_W-1:0] s2_ep22;
  output reg [MANT_W-1:0] s2_e1f;
  output reg signed [EXP_W-1:0] s2_e1e;
  output reg [MANT_W-1:0] s2_wf;
  output reg signed [EXP_W-1:0] s2_we;
  output reg [PV_W-1:0] s2_pv;
  output reg [KF_P_W-1:0] s2_q12;
  output reg [KF_P_W-1:0] s2_p22;
  output reg signed [EXP_W-1:0] s2_de;
  output reg [MANT_W-1:0] s2_df;

  // STATE FIELDS
  wire [KF_P_W-1:0] p11_in;
  wire [KF_P_W-1:0] q12_in;
  wire [KF_P_W-1:0] p22_in;
  wire [MANT_W-1:0] df_in;
  wire signed [EXP_W-1:0] de_in;
  wire [PV_W-1:0] v_in;

  assign p11_in = in_p[KF_PS_P11_LSB+:KF_P_W];
  assign q12_in = in_p[KF_PS_Q12_LSB+:KF_P_W];
  assign p22_in = in_p[KF_PS_P22_LSB+:KF_P_W];
  assign df_in  = in_p[KF_PS_DF_LSB+:MANT_W];
  assign de_in  = {{(EXP_W - KF_EXP_W) {in_p[KF_PS_W-1]}}, in_p[KF_PS_DE_LSB+:KF_EXP_W]};
  assign v_in   = {{(PV_W - KF_VR_W - VAR_SHIFT) {1'b0}}, in_vr, {VAR_SHIFT{1'b0}}};

  // STAGE 1
  // a P11, a Q12 partial products, fl of P, f(D) a, f(D) Vr, P22 + V
  reg [PROD_W-1:0] s1_pa_lo;
  reg [R_W+PHI_PART_W-1:0] s1_pa_hi;
  reg [PROD_W-1:0] s1_qa_lo;
  reg [R_W+PHI_PART_W-1:0] s1_qa_hi;
  reg [FLT_W-1:0] s1_fl_p11;
  reg [FLT_W-1:0] s1_fl_q12;
  reg [FLT_W-1:0] s1_fl_p22;
  reg [MANT_W+R_W-1:0] s1_da;
  reg [MANT_W+KF_VR_W-1:0] s1_dv;
  reg [PV_W-1:0] s1_pv;
  reg [KF_P_W-1:0] s1_q12;
  reg [KF_P_W-1:0] s1_p22;
  reg signed [EXP_W-1:0] s1_de;
  reg [MANT_W-1:0] s1_df;
  reg [KF_VR_W-1:0] s1_vr;

  always @(posedge clk) begin
    s1_pa_lo  <= in_a * p11_in[SPLIT-1:0];
    s1_pa_hi  <= in_a * p11_in[KF_P_W-1:SPLIT];
    s1_qa_lo  <= in_a * q12_in[SPLIT-1:0];
    s1_qa_hi  <= in_a * q12_in[KF_P_W-1:SPLIT];
    s1_fl_p11 <= norm_u({{(NORM_W - KF_P_W) {1'b0}}, p11_in});
    s1_fl_q12 <= norm_u({{(NORM_W - KF_P_W) {1'b0}}, q12_in});
    s1_fl_p22 <= norm_u({{(NORM_W - KF_P_W) {1'b0}}, p22_in});
    s1_da     <= df_in * in_a;
    s1_dv     <= df_in * in_vr;
    s1_pv     <= {2'b00, p22_in} + v_in;
    s1_q12    <= q12_in;
    s1_p22    <= p22_in;
    s1_de     <= de_in;
    s1_df     <= df_in;
    s1_vr     <= in_vr;
  end

  // STAGE 2
  // A1, A2, f(P) Vr products, E1 = D a 2^-16, W = D Vr 2^s
  wire [KF_P_W+R_W+1:0] a1_sum;
  wire [KF_P_W+R_W+1:0] a2_sum;
  wire [FLT_W-1:0] e1_norm;
  wire [FLT_W-1:0] w_norm;

  assign a1_sum = {2'b00, s1_pa_hi, {SPLIT{1'b0}}} +
      {{(KF_P_W - SPLIT + 2) {1'b0}}, s1_pa_lo} + HALF_A[KF_P_W+R_W+1:0];
  assign a2_sum = {2'b00, s1_qa_hi, {SPLIT{1'b0}}} +
      {{(KF_P_W - SPLIT + 2) {1'b0}}, s1_qa_lo} + HALF_A[KF_P_W+R_W+1:0];
  assign e1_norm = norm_u({{(NORM_W - MANT_W - R_W) {1'b0}}, s1_da});
  assign w_norm = norm_u({{(NORM_W - MANT_W - KF_VR_W) {1'b0}}, s1_dv});

  always @(posedge clk) begin
    s2_a1   <= a1_sum[KF_A_SHIFT+:KF_P_W];
    s2_a2   <= a2_sum[KF_A_SHIFT+:KF_P_W];
    s2_np11 <= s1_fl_p11[MANT_W-1:0] * s1_vr;
    s2_nq12 <= s1_fl_q12[MANT_W-1:0] * s1_vr;
    s2_np22 <= s1_fl_p22[MANT_W-1:0] * s1_vr;
    s2_ep11 <= s1_fl_p11[FLT_W-1:MANT_W];
    s2_eq12 <= s1_fl_q12[FLT_W-1:MANT_W];
    s2_ep22 <= s1_fl_p22[FLT_W-1:MANT_W];
    s2_e1f  <= e1_norm[MANT_W-1:0];
    s2_e1e  <= s1_de + $signed(e1_norm[FLT_W-1:MANT_W]) - KF_A_SHIFT[EXP_W-1:0];
    s2_wf   <= w_norm[MANT_W-1:0];
    s2_we   <= s1_de + $signed(w_norm[FLT_W-1:MANT_W]) + VAR_SHIFT[EXP_W-1:0];
    s2_pv   <= s1_pv;
    s2_q12  <= s1_q12;
    s2_p22  <= s1_p22;
    s2_de   <= s1_de;
    s2_df   <= s1_df;
  end

  // bits below the rounding point and above the result
  wire unused_bits;
  assign unused_bits = ^{
    a1_sum[KF_P_W+R_W+1:KF_P_W+KF_A_SHIFT],
    a1_sum[KF_A_SHIFT-1:0],
    a2_sum[KF_P_W+R_W+1:KF_P_W+KF_A_SHIFT],
    a2_sum[KF_A_SHIFT-1:0]
  };

endmodule
