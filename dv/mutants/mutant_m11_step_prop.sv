// Rise of the Kalman determinant D in one update, against the reciprocal of S.

module mutant_m11_step_prop (
    clk,
    rst_n,
    in_valid,
    in_p,
    in_vr,
    valid_pipe,
    wf,
    we,
    recip_y,
    recip_l,
    wy,
    out_p
);

  `include "mtf_defs.vh"

  localparam integer L_W = $clog2(KF_S_W);
  localparam integer EXP_W = KF_EXP_W + 2;  // exponents inside the views
  localparam integer DV_W = KF_FMANT_W + KF_VR_W;
  localparam integer WY_W = KF_FMANT_W + KF_RECIP_W;
  localparam integer EXP_HIGH = KF_D0_EXP;
  localparam integer EXP_LOW = -102;  // lowest input exponent without a wrap of the output
  localparam integer DROP = 26;  // largest fall of the exponent in one update

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [2*KF_PS_W-1:0] in_p;
  input logic [2*KF_VR_W-1:0] in_vr;
  input logic [KF_UPD_LAT-1:0] valid_pipe;
  input logic [2*KF_FMANT_W-1:0] wf;
  input logic [2*EXP_W-1:0] we;
  input logic [2*KF_RECIP_W-1:0] recip_y;
  input logic [2*L_W-1:0] recip_l;
  input logic [2*WY_W-1:0] wy;
  input logic [2*KF_PS_W-1:0] out_p;

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb assume (rst_n == !init_reg);

  for (genvar v = 0; v < 2; v++) begin : g_view
    localparam integer VAR_SHIFT = (v == 0) ? KF_VAR_SHIFT_RPHI : KF_VAR_SHIFT_RZ;

    logic [KF_FMANT_W-1:0] df_in;
    logic signed [KF_EXP_W-1:0] de_in;
    logic [KF_VR_W-1:0] vr_in;
    logic [KF_RECIP_W-1:0] y_now;
    logic [L_W-1:0] l_now;
    logic [KF_FMANT_W-1:0] wf_now;
    logic signed [EXP_W-1:0] we_now;
    logic [WY_W-1:0] wy_now;

    assign df_in  = in_p[v*KF_PS_W+KF_PS_DF_LSB+:KF_FMANT_W];
    assign de_in  = in_p[v*KF_PS_W+KF_PS_DE_LSB+:KF_EXP_W];
    assign vr_in  = in_vr[v*KF_VR_W+:KF_VR_W];
    assign y_now  = recip_y[v*KF_RECIP_W+:KF_RECIP_W];
    assign l_now  = recip_l[v*L_W+:L_W];
    assign wf_now = wf[v*KF_FMANT_W+:KF_FMANT_W];
    assign we_now = we[v*EXP_W+:EXP_W];
    assign wy_now = wy[v*WY_W+:WY_W];

    // INPUT STATE
    // A normalized D inside the exponent range, and Vr = max(VAR + MS, 1)
    always_comb
      if (in_valid) begin
        assume (df_in[KF_FMANT_W-1]);
        assume (de_in >= EXP_LOW && de_in <= EXP_HIGH);
        assume (vr_in != 0);
      end

    // RECIPROCAL
    // M11_recip.sby proves both for every S.
    always_comb
      if (!init_reg && valid_pipe[9]) begin
        assume (y_now[KF_RECIP_W-1]);
        assume (l_now < KF_S_W);
      end

    // OPERANDS
    // pipe[k] holds the value of the update whose stage-k registers are current
    logic [KF_FMANT_W-1:0] df_pipe[1:KF_UPD_LAT];
    logic signed [EXP_W-1:0] de_pipe[1:KF_UPD_LAT];
    logic [DV_W-1:0] dv_pipe[1:2];
    logic [KF_FMANT_W-1:0] wf_pipe[3:10];
    logic signed [EXP_W-1:0] we_pipe[3:10];
    logic [WY_W-1:0] wy_pipe[11:13];
    logic signed [EXP_W-1:0] ye_pipe[11:13];  // exponent of W y, e(W) - L - 17

    always_ff @(posedge clk) begin
      df_pipe[1] <= df_in;
      de_pipe[1] <= EXP_W'(de_in);
      for (int k = 2; k <= KF_UPD_LAT; k++) begin
        df_pipe[k] <= df_pipe[k-1];
        de_pipe[k] <= de_pipe[k-1];
      end
      dv_pipe[1] <= df_in * vr_in;
      dv_pipe[2] <= dv_pipe[1];
      wf_pipe[3] <= wf_now;
      we_pipe[3] <= we_now;
      for (int k = 4; k <= 10; k++) begin
        wf_pipe[k] <= wf_pipe[k-1];
        we_pipe[k] <= we_pipe[k-1];
      end
      wy_pipe[11] <= wf_pipe[10] * y_now;
      ye_pipe[11] <= we_pipe[10] - EXP_W'(l_now) - EXP_W'(KF_RECIP_W);
      for (int k = 12; k <= 13; k++) begin
        wy_pipe[k] <= wy_pipe[k-1];
        ye_pipe[k] <= ye_pipe[k-1];
      end
    end

    // W = D V, ROUNDED DOWN
    logic signed [EXP_W-1:0] w_shift;
    logic [DV_W-1:0] w_scaled;

    assign w_shift  = we_now - de_pipe[2] - EXP_W'(VAR_SHIFT);
    assign w_scaled = DV_W'(wf_now) << w_shift;

    always_comb
      if (!init_reg && valid_pipe[1]) begin
        assert (w_shift >= 0 && w_shift <= KF_VR_W);
        assert (w_scaled <= dv_pipe[2]);
        assert (wf_now[KF_FMANT_W-1]);
      end

    // PRODUCT W y
    always_comb if (!init_reg && valid_pipe[10]) assert (wy_now == wy_pipe[11]);

    // D' = W y 2^-(L+17), ROUNDED DOWN
    logic [KF_FMANT_W-1:0] df_out;
    logic signed [KF_EXP_W-1:0] de_out;
    logic signed [EXP_W-1:0] d_shift;
    logic [WY_W-1:0] d_scaled;

    assign df_out   = out_p[v*KF_PS_W+KF_PS_DF_LSB+:KF_FMANT_W];
    assign de_out   = out_p[v*KF_PS_W+KF_PS_DE_LSB+:KF_EXP_W];
    assign d_shift  = EXP_W'(de_out) - ye_pipe[13];
    assign d_scaled = WY_W'(df_out) << d_shift;

    always_comb
      if (!init_reg && valid_pipe[KF_UPD_LAT-1]) begin
        assert (d_shift >= 0 && d_shift <= KF_RECIP_W);
        assert (d_scaled <= wy_pipe[13]);
        assert (df_out[KF_FMANT_W-1]);
        assert (EXP_W'(de_out) >= de_pipe[KF_UPD_LAT] - DROP);
      end

    // VACUITY
    always_comb
      cover (!init_reg && valid_pipe[KF_UPD_LAT-1] && de_pipe[KF_UPD_LAT] == EXP_HIGH &&
             EXP_W'(de_out) > de_pipe[KF_UPD_LAT]);
  end

endmodule

bind mtf_kf_update mutant_m11_step_prop u_mutant_m11_step_prop (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_p      (in_p),
    .in_vr     (in_vr),
    .valid_pipe(valid_pipe),
    .wf        ({g_view[1].u_view.s2_wf, g_view[0].u_view.s2_wf}),
    .we        ({g_view[1].u_view.s2_we, g_view[0].u_view.s2_we}),
    .recip_y   (recip_y),
    .recip_l   (recip_l),
    .wy        ({g_view[1].u_view.s11_wy, g_view[0].u_view.s11_wy}),
    .out_p     (out_p)
);
