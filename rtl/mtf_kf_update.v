// One Kalman layer update of both views, a fixed 13-stage pipeline.

module mtf_kf_update (
    clk,
    rst_n,
    in_valid,
    in_hit,
    in_a,
    in_vr,
    in_phi,
    in_z,
    in_p,
    in_x,
    in_sat,
    out_valid,
    out_hit,
    out_p,
    out_x,
    out_sat
);

  `include "mtf_defs.vh"

  // PORTS
  // in_x and in_sat belong to the update presented on the other inputs
  // KF_X_LATE cycles earlier.
  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_hit;
  input wire [R_W-1:0] in_a;  // max(r - r_ref, 0)
  input wire [2*KF_VR_W-1:0] in_vr;  // r-phi, then r-z
  input wire [PHI_W-1:0] in_phi;
  input wire [Z_W-1:0] in_z;
  input wire [2*KF_PS_W-1:0] in_p;
  input wire [2*KF_XS_W-1:0] in_x;
  input wire in_sat;
  output wire out_valid;
  output wire out_hit;
  output wire [2*KF_PS_W-1:0] out_p;
  output wire [2*KF_XS_W-1:0] out_x;  // passed through when out_hit is low
  output wire out_sat;

  // WIDTHS
  localparam integer MANT_W = KF_FMANT_W;
  localparam integer EXP_W = KF_EXP_W + 2;  // transient exponents, no wrap
  localparam integer FLT_W = EXP_W + MANT_W;  // {exponent, mantissa}
  localparam integer SPLIT = 17;  // partial products split at bit 17
  localparam integer PHI_PART_W = KF_P_W - SPLIT;
  localparam integer XHI_W = KF_X_W - SPLIT;
  localparam integer PROD_W = R_W + SPLIT;  // a * low part
  localparam integer PV_W = KF_P_W + 2;
  localparam integer PVA_W = KF_P_W + 3;
  localparam integer V1_W = KF_P_W + 1;  // |v1|, |v2|
  localparam integer NP_W = MANT_W + KF_VR_W;  // f(P) * Vr
  localparam integer MEAS_W = PHI_W + KF_X_FRAC;
  localparam integer B_W = KF_X_W + 2;
  localparam integer RESID_W = KF_X_W + 3;  // signed residual
  localparam integer MPROD_W = 2 * MANT_W;
  localparam integer G_W = MANT_W + 1;  // signed gain mantissa product
  localparam integer GY_W = G_W + KF_RECIP_W + 1;
  localparam integer NY_W = MANT_W + KF_RECIP_W;
  localparam integer SH_W = 10;  // signed shift amounts
  localparam integer Z_CLAMP_W = KF_X_W + 3;  // 2 x + z keeps the saturation outcome
  localparam integer CHI2_CLAMP_W = KF_CHI2_W + 2;
  localparam integer Q_W = KF_P_W + 1;
  localparam integer L_W = $clog2(KF_S_W);
  localparam integer NORM_W = 36;  // widest value normalized
  localparam integer WIDE = 64;
  localparam signed [SH_W-1:0] ONE_SH = 1;
  localparam signed [SH_W-1:0] CHI2_SH = KF_CHI2_FRAC[SH_W-1:0];
  localparam signed [SH_W-1:0] RECIP_SH = KF_RECIP_W[SH_W-1:0];  // 1/S = y 2^-(L + 17)
  localparam [WIDE-1:0] HALF_A = 64'd1 << (KF_A_SHIFT - 1);
  localparam [WIDE-1:0] HALF_G = 64'd1 << (KF_PROD_SHIFT - 1);
  localparam signed [EXP_W-1:0] MANT_E = MANT_W[EXP_W-1:0];
  localparam signed [SH_W-1:0] EXP_MAX = (1 << (KF_EXP_W - 1)) - 1;
  localparam signed [SH_W-1:0] EXP_MIN = -(1 << (KF_EXP_W - 1));
  localparam signed [KF_X_W+4:0] X_MAX = (1 << (KF_X_W - 1)) - 1;
  localparam signed [KF_X_W+4:0] X_MIN = -(1 << (KF_X_W - 1));

  genvar v;

  // FUNCTIONS
  // norm of an unsigned value: {k, M} with value ~ M * 2^k, M in [2^16, 2^17) or zero
  function automatic [FLT_W-1:0] norm_u;
    input [NORM_W-1:0] value;
    integer i;
    reg [7:0] length;
    reg [NORM_W-MANT_W-1:0] unused_high;
    reg [MANT_W-1:0] mant;
    reg signed [EXP_W-1:0] shift;
    begin
      length = 8'd0;
      for (i = 0; i < NORM_W; i = i + 1) begin
        if (value[i]) begin
          length = i[7:0] + 8'd1;
        end
      end
      shift = $signed({{(EXP_W - 8) {1'b0}}, length}) - MANT_E;
      if (length == 0) begin
        shift = {EXP_W{1'b0}};
        {unused_high, mant} = {NORM_W{1'b0}};
      end else if (!shift[EXP_W-1]) begin
        {unused_high, mant} = value >> shift;
      end else begin
        {unused_high, mant} = value << (MANT_E - $signed({{(EXP_W - 8) {1'b0}}, length}));
      end
      norm_u = {shift, mant};
    end
  endfunction

  function automatic signed [SH_W-1:0] ext_sh;
    input signed [EXP_W-1:0] value;
    begin
      ext_sh = {{(SH_W - EXP_W) {value[EXP_W-1]}}, value};
    end
  endfunction

  // fadd alignment: {exponent, larger mantissa, smaller mantissa shifted down}
  function automatic [EXP_W+2*MANT_W-1:0] align;
    input [MANT_W-1:0] f_first;
    input signed [EXP_W-1:0] e_first;
    input [MANT_W-1:0] f_second;
    input signed [EXP_W-1:0] e_second;
    reg signed [EXP_W-1:0] diff;
    begin
      if (f_first == 0) begin
        align = {e_second, f_second, {MANT_W{1'b0}}};
      end else if (f_second == 0) begin
        align = {e_first, f_first, {MANT_W{1'b0}}};
      end else if (e_first >= e_second) begin
        diff  = e_first - e_second;
        align = {e_first, f_first, (diff >= MANT_E) ? {MANT_W{1'b0}} : f_second >> diff};
      end else begin
        diff  = e_second - e_first;
        align = {e_second, f_second, (diff >= MANT_E) ? {MANT_W{1'b0}} : f_first >> diff};
      end
    end
  endfunction

  // value * 2^shift, floor for negative shifts, clamped to out_w signed bits
  function automatic [WIDE-1:0] shift_clamp;
    input signed [WIDE-1:0] value;
    input signed [SH_W-1:0] shift;
    input integer out_w;
    reg signed [WIDE-1:0] result;
    reg signed [WIDE-1:0] limit;
    reg signed [31:0] amount;
    begin
      limit  = $signed({{(WIDE - 1) {1'b0}}, 1'b1}) <<< (out_w - 1);
      amount = {{(32 - SH_W) {shift[SH_W-1]}}, shift};
      if (amount >= 0) begin
        if (amount >= out_w) begin
          result = (value > 0) ? limit : (value < 0) ? -limit : {WIDE{1'b0}};
        end else begin
          result = value <<< amount;
          if ((result >>> amount) != value) begin
            result = value[WIDE-1] ? -limit : limit;
          end
        end
      end else if (-amount >= WIDE - 1) begin
        result = value[WIDE-1] ? {WIDE{1'b1}} : {WIDE{1'b0}};
      end else begin
        result = value >>> (-amount);
      end
      if (result >= limit) begin
        result = limit - 1;
      end else if (result < -limit) begin
        result = -limit;
      end
      shift_clamp = result;
    end
  endfunction

  // SHARED PIPELINE
  reg [KF_UPD_LAT-1:0] valid_pipe;
  reg [KF_UPD_LAT-1:0] hit_pipe;
  reg [R_W-1:0] a_pipe[1:KF_X_LATE];
  reg [PHI_W-1:0] phi_pipe[1:KF_X_LATE+1];
  reg [Z_W-1:0] z_pipe[1:KF_X_LATE+1];
  reg sat_pipe[KF_X_LATE+1:KF_UPD_LAT-1];
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= {KF_UPD_LAT{1'b0}};
      hit_pipe   <= {KF_UPD_LAT{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[KF_UPD_LAT-2:0], in_valid};
      hit_pipe   <= {hit_pipe[KF_UPD_LAT-2:0], in_valid && in_hit};
    end
  end

  always @(posedge clk) begin
    a_pipe[1]   <= in_a;
    phi_pipe[1] <= in_phi;
    z_pipe[1]   <= in_z;
    for (k = 2; k <= KF_X_LATE; k = k + 1) begin
      a_pipe[k] <= a_pipe[k-1];
    end
    for (k = 2; k <= KF_X_LATE + 1; k = k + 1) begin
      phi_pipe[k] <= phi_pipe[k-1];
      z_pipe[k]   <= z_pipe[k-1];
    end
    sat_pipe[KF_X_LATE+1] <= in_sat;
    for (k = KF_X_LATE + 2; k <= KF_UPD_LAT - 1; k = k + 1) begin
      sat_pipe[k] <= sat_pipe[k-1];
    end
  end

  // gain and covariance shifts share the reciprocal exponent
  wire [2*KF_RECIP_W-1:0] recip_y;
  wire [2*L_W-1:0] recip_l;
  wire [1:0] x_sat;
  wire [1:0] range_error;  // observed by the bound covariance checker
  wire unused_range_error;

  assign unused_range_error = ^range_error;

  // VIEWS
  generate
    for (v = 0; v < 2; v = v + 1) begin : g_view
      localparam integer VAR_SHIFT = (v == 0) ? KF_VAR_SHIFT_RPHI : KF_VAR_SHIFT_RZ;

      wire [KF_P_W-1:0] p11_in;
      wire [KF_P_W-1:0] q12_in;
      wire [KF_P_W-1:0] p22_in;
      wire [MANT_W-1:0] df_in;
      wire signed [EXP_W-1:0] de_in;
      wire [KF_VR_W-1:0] vr_in;
      wire [PV_W-1:0] v_in;

      assign p11_in = in_p[v*KF_PS_W+KF_PS_P11_LSB+:KF_P_W];
      assign q12_in = in_p[v*KF_PS_W+KF_PS_Q12_LSB+:KF_P_W];
      assign p22_in = in_p[v*KF_PS_W+KF_PS_P22_LSB+:KF_P_W];
      assign df_in = in_p[v*KF_PS_W+KF_PS_DF_LSB+:MANT_W];
      assign de_in = {
        {(EXP_W - KF_EXP_W) {in_p[v*KF_PS_W+KF_PS_W-1]}}, in_p[v*KF_PS_W+KF_PS_DE_LSB+:KF_EXP_W]
      };
      assign vr_in = in_vr[v*KF_VR_W+:KF_VR_W];
      assign v_in = {{(PV_W - KF_VR_W - VAR_SHIFT) {1'b0}}, vr_in, {VAR_SHIFT{1'b0}}};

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
        s1_dv     <= df_in * vr_in;
        s1_pv     <= {2'b00, p22_in} + v_in;
        s1_q12    <= q12_in;
        s1_p22    <= p22_in;
        s1_de     <= de_in;
        s1_df     <= df_in;
        s1_vr     <= vr_in;
      end

      // STAGE 2
      // A1, A2, f(P) Vr products, E1 = D a 2^-16, W = D Vr 2^s
      wire [KF_P_W+R_W+1:0] a1_sum;
      wire [KF_P_W+R_W+1:0] a2_sum;
      wire [FLT_W-1:0] e1_norm;
      wire [FLT_W-1:0] w_norm;
      reg [KF_P_W-1:0] s2_a1;
      reg [KF_P_W-1:0] s2_a2;
      reg [NP_W-1:0] s2_np11;
      reg [NP_W-1:0] s2_nq12;
      reg [NP_W-1:0] s2_np22;
      reg signed [EXP_W-1:0] s2_ep11;
      reg signed [EXP_W-1:0] s2_eq12;
      reg signed [EXP_W-1:0] s2_ep22;
      reg [MANT_W-1:0] s2_e1f;
      reg signed [EXP_W-1:0] s2_e1e;
      reg [MANT_W-1:0] s2_wf;
      reg signed [EXP_W-1:0] s2_we;
      reg [PV_W-1:0] s2_pv;
      reg [KF_P_W-1:0] s2_q12;
      reg [KF_P_W-1:0] s2_p22;
      reg signed [EXP_W-1:0] s2_de;
      reg [MANT_W-1:0] s2_df;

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
        s3_aa_lo <= a_pipe[2] * s2_a1[SPLIT-1:0];
        s3_aa_hi <= a_pipe[2] * s2_a1[KF_P_W-1:SPLIT];
        s3_pva <= $signed({1'b0, s2_pv}) - $signed({2'b00, s2_a2, 1'b0});
        s3_np11f <= np11_norm[MANT_W-1:0];
        s3_np11e <= s2_ep11 + $signed(np11_norm[FLT_W-1:MANT_W]) + VAR_SHIFT[EXP_W-1:0];
        s3_nq12f <= nq12_norm[MANT_W-1:0];
        s3_nq12e <= s2_eq12 + $signed(nq12_norm[FLT_W-1:MANT_W]) + VAR_SHIFT[EXP_W-1:0];
        s3_np22f <= np22_norm[MANT_W-1:0];
        s3_np22e <= s2_ep22 + $signed(np22_norm[FLT_W-1:MANT_W]) + VAR_SHIFT[EXP_W-1:0];
        s3_e2p <= s2_e1f * a_pipe[2];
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
      reg [KF_P_W-1:0] s4_c;
      reg signed [PVA_W-1:0] s4_pva;
      reg [MANT_W-1:0] s4_m1;
      reg signed [EXP_W-1:0] s4_k1;
      reg s4_v1_neg;
      reg [MANT_W-1:0] s4_m2;
      reg signed [EXP_W-1:0] s4_k2;
      reg s4_v2_neg;
      reg [MANT_W-1:0] s4_e2f;
      reg signed [EXP_W-1:0] s4_e2e;
      reg [EXP_W+2*MANT_W-1:0] s4_n11;
      reg [EXP_W+2*MANT_W-1:0] s4_n12;
      reg [MANT_W-1:0] s4_np22f;
      reg signed [EXP_W-1:0] s4_np22e;
      reg [MANT_W-1:0] s4_wf;
      reg signed [EXP_W-1:0] s4_we;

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

      // CARRIED VALUES
      // pipe[k] holds its value in the cycle of the stage-k registers
      reg [MANT_W-1:0] m1_pipe[5:8];
      reg [MANT_W-1:0] m2_pipe[5:8];
      reg neg1_pipe[5:8];
      reg neg2_pipe[5:8];
      reg signed [EXP_W-1:0] k1_pipe[5:10];
      reg signed [EXP_W-1:0] k2_pipe[5:10];
      reg [MANT_W-1:0] wf_pipe[5:10];
      reg signed [EXP_W-1:0] we_pipe[5:10];
      reg [MANT_W-1:0] n11f_pipe[6:10];
      reg signed [EXP_W-1:0] n11e_pipe[6:10];
      reg [MANT_W-1:0] n12f_pipe[6:10];
      reg signed [EXP_W-1:0] n12e_pipe[6:10];
      reg [MANT_W-1:0] n22f_pipe[7:10];
      reg signed [EXP_W-1:0] n22e_pipe[7:10];
      reg [KF_X_W-1:0] x1_pipe[5:12];
      reg [KF_X_W-1:0] x2_pipe[5:12];
      reg [KF_CHI2_W-1:0] chi2_pipe[5:12];
      reg s_bad_pipe[5:12];
      integer j;

      // STAGE 5
      // S, add N11 and N12, align N22, a x1 partial products (the x part enters)
      wire [KF_X_W-1:0] x1_in;
      wire [KF_X_W-1:0] x2_in;
      wire [KF_CHI2_W-1:0] chi2_in;
      wire signed [PVA_W-1:0] s_sum;
      reg [KF_S_W-1:0] s5_s;
      reg [MANT_W:0] s5_n11_sum;
      reg signed [EXP_W-1:0] s5_n11_e;
      reg [MANT_W:0] s5_n12_sum;
      reg signed [EXP_W-1:0] s5_n12_e;
      reg [EXP_W+2*MANT_W-1:0] s5_n22;
      reg [PROD_W-1:0] s5_xa_lo;
      reg signed [R_W+XHI_W:0] s5_xa_hi;

      assign x1_in   = in_x[v*KF_XS_W+KF_XS_X1_LSB+:KF_X_W];
      assign x2_in   = in_x[v*KF_XS_W+KF_XS_X2_LSB+:KF_X_W];
      assign chi2_in = in_x[v*KF_XS_W+KF_XS_CHI2_LSB+:KF_CHI2_W];
      assign s_sum   = $signed({3'b000, s4_c}) + s4_pva;

      always @(posedge clk) begin
        s5_s <= s_sum[KF_S_W-1:0];
        s5_n11_sum <= {1'b0, s4_n11[2*MANT_W-1:MANT_W]} + {1'b0, s4_n11[MANT_W-1:0]};
        s5_n11_e <= s4_n11[EXP_W+2*MANT_W-1:2*MANT_W];
        s5_n12_sum <= {1'b0, s4_n12[2*MANT_W-1:MANT_W]} + {1'b0, s4_n12[MANT_W-1:0]};
        s5_n12_e <= s4_n12[EXP_W+2*MANT_W-1:2*MANT_W];
        s5_n22 <= align(s4_np22f, s4_np22e, s4_e2f, s4_e2e);
        s5_xa_lo <= a_pipe[KF_X_LATE] * x1_in[SPLIT-1:0];
        s5_xa_hi <= $signed({1'b0, a_pipe[KF_X_LATE]}) * $signed(x1_in[KF_X_W-1:SPLIT]);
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
          m1_pipe[j]   <= m1_pipe[j-1];
          m2_pipe[j]   <= m2_pipe[j-1];
          neg1_pipe[j] <= neg1_pipe[j-1];
          neg2_pipe[j] <= neg2_pipe[j-1];
        end
        for (j = 6; j <= 10; j = j + 1) begin
          k1_pipe[j] <= k1_pipe[j-1];
          k2_pipe[j] <= k2_pipe[j-1];
          wf_pipe[j] <= wf_pipe[j-1];
          we_pipe[j] <= we_pipe[j-1];
        end
        for (j = 7; j <= 10; j = j + 1) begin
          n11f_pipe[j] <= n11f_pipe[j-1];
          n11e_pipe[j] <= n11e_pipe[j-1];
          n12f_pipe[j] <= n12f_pipe[j-1];
          n12e_pipe[j] <= n12e_pipe[j-1];
        end
        for (j = 8; j <= 10; j = j + 1) begin
          n22f_pipe[j] <= n22f_pipe[j-1];
          n22e_pipe[j] <= n22e_pipe[j-1];
        end
        for (j = 6; j <= 12; j = j + 1) begin
          x1_pipe[j] <= x1_pipe[j-1];
          x2_pipe[j] <= x2_pipe[j-1];
          chi2_pipe[j] <= chi2_pipe[j-1];
          s_bad_pipe[j] <= s_bad_pipe[j-1];
        end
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

      mtf_kf_recip u_recip (
          .clk     (clk),
          .in_value(s5_s),
          .out_y   (recip_y[v*KF_RECIP_W+:KF_RECIP_W]),
          .out_l   (recip_l[v*L_W+:L_W])
      );

      assign n11_norm = norm_u({{(NORM_W - MANT_W - 1) {1'b0}}, s5_n11_sum});
      assign n12_norm = norm_u({{(NORM_W - MANT_W - 1) {1'b0}}, s5_n12_sum});
      assign b_sum = $signed(
          {{2{s5_xa_hi[R_W+XHI_W]}}, s5_xa_hi, {SPLIT{1'b0}}}
      ) + $signed(
          {{(KF_X_W + R_W + 3 - PROD_W) {1'b0}}, s5_xa_lo}
      ) + $signed(
          HALF_A[KF_X_W+R_W+2:0]
      );
      if (v == 0) begin : g_meas_phi
        assign meas16 = {phi_pipe[KF_X_LATE+1], {KF_X_FRAC{1'b0}}};
      end else begin : g_meas_z
        assign meas16 = {
          {(PHI_W - Z_W) {z_pipe[KF_X_LATE+1][Z_W-1]}}, z_pipe[KF_X_LATE+1], {KF_X_FRAC{1'b0}}
        };
      end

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
      reg [MANT_W-1:0] s8_mr;
      reg signed [EXP_W-1:0] s8_kr;
      reg s8_res_neg;

      assign res_norm = norm_u({{(NORM_W - RESID_W + 1) {1'b0}}, s7_res});

      always @(posedge clk) begin
        s8_mr <= res_norm[MANT_W-1:0];
        s8_kr <= res_norm[FLT_W-1:MANT_W];
        s8_res_neg <= s7_res_neg;
      end

      // STAGE 9: mantissa products
      reg [MPROD_W-1:0] s9_g1p;
      reg s9_g1_neg;
      reg [MPROD_W-1:0] s9_g2p;
      reg s9_g2_neg;
      reg [MPROD_W-1:0] s9_g3p;
      reg signed [EXP_W-1:0] s9_kr;

      always @(posedge clk) begin
        s9_g1p <= m1_pipe[8] * s8_mr;
        s9_g1_neg <= neg1_pipe[8] ^ s8_res_neg;
        s9_g2p <= m2_pipe[8] * s8_mr;
        s9_g2_neg <= neg2_pipe[8] ^ s8_res_neg;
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
      reg signed [GY_W-1:0] s11_gy1;
      reg signed [GY_W-1:0] s11_gy2;
      reg [MANT_W+KF_RECIP_W-1:0] s11_gy3;
      reg [NY_W-1:0] s11_ny11;
      reg [NY_W-1:0] s11_ny12;
      reg [NY_W-1:0] s11_ny22;
      reg [NY_W-1:0] s11_wy;
      reg signed [SH_W-1:0] s11_sh1;
      reg signed [SH_W-1:0] s11_sh2;
      reg signed [SH_W-1:0] s11_sh3;
      reg signed [SH_W-1:0] s11_qs11;
      reg signed [SH_W-1:0] s11_qs12;
      reg signed [SH_W-1:0] s11_qs22;
      reg signed [SH_W-1:0] s11_de;

      assign y = recip_y[v*KF_RECIP_W+:KF_RECIP_W];
      assign l_ext = $signed({{(SH_W - L_W) {1'b0}}, recip_l[v*L_W+:L_W]});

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

      assign z1_wide = shift_clamp(
          {{(WIDE - GY_W) {s11_gy1[GY_W-1]}}, s11_gy1}, s11_sh1, Z_CLAMP_W
      );
      assign z2_wide = shift_clamp(
          {{(WIDE - GY_W) {s11_gy2[GY_W-1]}}, s11_gy2}, s11_sh2, Z_CLAMP_W
      );
      assign z3_wide = shift_clamp(
          {{(WIDE - MANT_W - KF_RECIP_W) {1'b0}}, s11_gy3}, s11_sh3, CHI2_CLAMP_W + 1
      );
      assign q11_wide = shift_clamp({{(WIDE - NY_W) {1'b0}}, s11_ny11}, -s11_qs11, Q_W + 1);
      assign q12_wide = shift_clamp({{(WIDE - NY_W) {1'b0}}, s11_ny12}, -s11_qs12, Q_W + 1);
      assign q22_wide = shift_clamp({{(WIDE - NY_W) {1'b0}}, s11_ny22}, -s11_qs22, Q_W + 1);
      assign wy_norm = norm_u({{(NORM_W - NY_W) {1'b0}}, s11_wy});

      always @(posedge clk) begin
        s12_z1  <= z1_wide[Z_CLAMP_W-1:0];
        s12_z2  <= z2_wide[Z_CLAMP_W-1:0];
        s12_z3  <= z3_wide[CHI2_CLAMP_W-1:0];
        s12_c1  <= (s11_sh1 <= 0);
        s12_c2  <= (s11_sh2 <= 0);
        s12_c3  <= (s11_sh3 <= 0);
        s12_q11 <= q11_wide[Q_W-1:0];
        s12_q12 <= q12_wide[Q_W-1:0];
        s12_q22 <= q22_wide[Q_W-1:0];
        s12_df  <= wy_norm[MANT_W-1:0];
        s12_de  <= s11_de + ext_sh(wy_norm[FLT_W-1:MANT_W]);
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
      reg [KF_X_W-1:0] s13_x1;
      reg [KF_X_W-1:0] s13_x2;
      reg [KF_CHI2_W-1:0] s13_chi2;
      reg [KF_P_W-1:0] s13_p11;
      reg [KF_P_W-1:0] s13_q12;
      reg [KF_P_W-1:0] s13_p22;
      reg [MANT_W-1:0] s13_df;
      reg [KF_EXP_W-1:0] s13_de;
      reg s13_range_error;

      assign x1_sum = ($signed(
          {{4{x1_pipe[12][KF_X_W-1]}}, x1_pipe[12], 1'b0}
      ) + $signed(
          {{2{s12_z1[Z_CLAMP_W-1]}}, s12_z1}
      ) + $signed(
          {{(Z_CLAMP_W + 1) {1'b0}}, s12_c1}
      )) >>> 1;
      assign x2_sum = ($signed(
          {{4{x2_pipe[12][KF_X_W-1]}}, x2_pipe[12], 1'b0}
      ) + $signed(
          {{2{s12_z2[Z_CLAMP_W-1]}}, s12_z2}
      ) + $signed(
          {{(Z_CLAMP_W + 1) {1'b0}}, s12_c2}
      )) >>> 1;
      assign chi2_sum = ({{(CHI2_CLAMP_W - KF_CHI2_W + 1) {1'b0}}, chi2_pipe[12], 1'b0} +
                         {2'b00, s12_z3} + {{(CHI2_CLAMP_W + 1) {1'b0}}, s12_c3}) >> 1;
      assign x1_high = (x1_sum > X_MAX);
      assign x1_low = (x1_sum < X_MIN);
      assign x2_high = (x2_sum > X_MAX);
      assign x2_low = (x2_sum < X_MIN);
      assign p11_sum = {1'b0, s12_q11} + {1'b0, s12_q11 >> KF_MARGIN_SHIFT} + 2;
      assign p22_sum = {1'b0, s12_q22} + {1'b0, s12_q22 >> KF_MARGIN_SHIFT} + 2;
      assign q12_diff = $signed({1'b0, s12_q12}) - $signed({1'b0, s12_q12 >> KF_MARGIN_SHIFT}) - 1;
      assign update = hit_pipe[KF_UPD_LAT-2];
      assign x_sat[v] = update && (x1_high || x1_low || x2_high || x2_low);

      always @(posedge clk) begin
        if (update) begin
          s13_x1   <= x1_high ? X_MAX[KF_X_W-1:0] : x1_low ? X_MIN[KF_X_W-1:0] : x1_sum[KF_X_W-1:0];
          s13_x2   <= x2_high ? X_MAX[KF_X_W-1:0] : x2_low ? X_MIN[KF_X_W-1:0] : x2_sum[KF_X_W-1:0];
          s13_chi2 <= (chi2_sum >> KF_CHI2_W != 0) ? {KF_CHI2_W{1'b1}} : chi2_sum[KF_CHI2_W-1:0];
        end else begin
          s13_x1   <= x1_pipe[12];
          s13_x2   <= x2_pipe[12];
          s13_chi2 <= chi2_pipe[12];
        end
        s13_p11 <= (p11_sum >> KF_P_W != 0) ? {KF_P_W{1'b1}} : p11_sum[KF_P_W-1:0];
        s13_p22 <= (p22_sum >> KF_P_W != 0) ? {KF_P_W{1'b1}} : p22_sum[KF_P_W-1:0];
        s13_q12 <= q12_diff[Q_W+1] ? {KF_P_W{1'b0}} :
            (q12_diff >>> KF_P_W != 0) ? {KF_P_W{1'b1}} : q12_diff[KF_P_W-1:0];
        s13_df <= s12_df;
        s13_de <= s12_de[KF_EXP_W-1:0];
        // every clamp below lies outside the range the arithmetic guarantees
        s13_range_error <= update && (s_bad_pipe[12] || (p11_sum >> KF_P_W != 0) ||
            (p22_sum >> KF_P_W != 0) || (!q12_diff[Q_W+1] && (q12_diff >>> KF_P_W != 0)) ||
            (s12_de > EXP_MAX) || (s12_de < EXP_MIN));
      end

      assign out_p[v*KF_PS_W+:KF_PS_W] = {s13_de, s13_df, s13_p22, s13_q12, s13_p11};
      assign out_x[v*KF_XS_W+:KF_XS_W] = {s13_chi2, s13_x2, s13_x1};
      assign range_error[v] = s13_range_error;

      // bits below the rounding points and above the clamps
      wire unused_bits;
      assign unused_bits = ^{
        a1_sum[KF_P_W+R_W+1:KF_P_W+KF_A_SHIFT],
        a1_sum[KF_A_SHIFT-1:0],
        a2_sum[KF_P_W+R_W+1:KF_P_W+KF_A_SHIFT],
        a2_sum[KF_A_SHIFT-1:0],
        c_sum[KF_P_W+R_W+1:KF_P_W+KF_A_SHIFT],
        c_sum[KF_A_SHIFT-1:0],
        b_sum[KF_X_W+R_W+2],
        b_sum[KF_A_SHIFT-1:0],
        g1_sum[MPROD_W+1],
        g1_sum[KF_PROD_SHIFT-1:0],
        g2_sum[MPROD_W+1],
        g2_sum[KF_PROD_SHIFT-1:0],
        g3_sum[MPROD_W],
        g3_sum[KF_PROD_SHIFT-1:0],
        z1_wide[WIDE-1:Z_CLAMP_W],
        z2_wide[WIDE-1:Z_CLAMP_W],
        z3_wide[WIDE-1:CHI2_CLAMP_W],
        q11_wide[WIDE-1:Q_W],
        q12_wide[WIDE-1:Q_W],
        q22_wide[WIDE-1:Q_W]
      };
    end
  endgenerate

  // OUTPUTS
  reg out_sat_reg;

  always @(posedge clk) begin
    out_sat_reg <= sat_pipe[KF_UPD_LAT-1] || (|x_sat);
  end

  assign out_valid = valid_pipe[KF_UPD_LAT-1];
  assign out_hit   = hit_pipe[KF_UPD_LAT-1];
  assign out_sat   = out_sat_reg;

endmodule
