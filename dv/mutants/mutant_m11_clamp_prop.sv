// Left shifts of the Kalman update against the overflow clamp that the deliberate test bug M11 changes.

module mutant_m11_clamp_prop (
    clk,
    rst_n,
    in_valid,
    in_p,
    valid_pipe,
    gy1,
    sh1,
    gy2,
    sh2,
    gy3,
    sh3,
    ny11,
    qs11,
    ny12,
    qs12,
    ny22,
    qs22
);

  `include "mtf_defs.vh"

  localparam integer GY_W = KF_FMANT_W + KF_RECIP_W + 2;  // signed gain times y
  localparam integer NY_W = KF_FMANT_W + KF_RECIP_W;  // f(N) times y, unsigned
  localparam integer SH_W = 10;
  localparam integer Z_OUT_W = KF_X_W + 3;  // out_w of the x1 and x2 gain shifts
  localparam integer CHI2_OUT_W = KF_CHI2_W + 3;
  localparam integer Q_OUT_W = KF_P_W + 2;
  localparam integer STAGE = 10;  // valid_pipe bit of the stage-11 registers

  // D at most 1.5 times its seed value 2^62
  localparam logic signed [KF_EXP_W-1:0] D_EXP_MAX = KF_D0_EXP[KF_EXP_W-1:0];
  localparam [KF_FMANT_W-1:0] D_MANT_MAX = 3 << (KF_FMANT_W - 2);

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [2*KF_PS_W-1:0] in_p;
  input logic [KF_UPD_LAT-1:0] valid_pipe;
  input logic [2*GY_W-1:0] gy1;
  input logic [2*SH_W-1:0] sh1;
  input logic [2*GY_W-1:0] gy2;
  input logic [2*SH_W-1:0] sh2;
  input logic [2*NY_W-1:0] gy3;
  input logic [2*SH_W-1:0] sh3;
  input logic [2*NY_W-1:0] ny11;
  input logic [2*SH_W-1:0] qs11;
  input logic [2*NY_W-1:0] ny12;
  input logic [2*SH_W-1:0] qs12;
  input logic [2*NY_W-1:0] ny22;
  input logic [2*SH_W-1:0] qs22;

  // True when value * 2^amount leaves the 64 bits of the shift, for a shift
  // that takes the left-shift arm (0 <= amount < out_w).
  function automatic logic overflows(logic signed [63:0] value, logic signed [SH_W-1:0] amount,
                                     int out_w);
    logic signed [127:0] product;
    if (amount < 0 || int'(amount) >= out_w) return 1'b0;
    product = 128'(value) <<< amount;
    return product >= (128'sd1 <<< 63) || product < -(128'sd1 <<< 63);
  endfunction

  function automatic logic d_in_range(logic [KF_PS_W-1:0] state);
    logic signed [KF_EXP_W-1:0] exponent;
    logic [KF_FMANT_W-1:0] mantissa;
    exponent = state[KF_PS_DE_LSB+:KF_EXP_W];
    mantissa = state[KF_PS_DF_LSB+:KF_FMANT_W];
    return exponent < D_EXP_MAX || (exponent == D_EXP_MAX && mantissa <= D_MANT_MAX);
  endfunction

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb assume (rst_n == !init_reg);

  // INPUT STATE
  // M11_engine.sby proves this range from the rise of D per update, which
  // M11_step.sby and M11_recip.sby bound while S >= V - 3.
  always_comb
    if (in_valid) assume (d_in_range(in_p[0+:KF_PS_W]) && d_in_range(in_p[KF_PS_W+:KF_PS_W]));

  // NO OVERFLOW
  for (genvar v = 0; v < 2; v++) begin : g_view
    logic signed [63:0] z1_value;
    logic signed [63:0] z2_value;
    logic signed [63:0] z3_value;
    logic signed [63:0] q11_value;
    logic signed [63:0] q12_value;
    logic signed [63:0] q22_value;
    logic checked;

    assign z1_value  = 64'($signed(gy1[v*GY_W+:GY_W]));
    assign z2_value  = 64'($signed(gy2[v*GY_W+:GY_W]));
    assign z3_value  = 64'(gy3[v*NY_W+:NY_W]);
    assign q11_value = 64'(ny11[v*NY_W+:NY_W]);
    assign q12_value = 64'(ny12[v*NY_W+:NY_W]);
    assign q22_value = 64'(ny22[v*NY_W+:NY_W]);
    assign checked   = !init_reg && valid_pipe[STAGE];

    always_comb if (checked) assert (!overflows(z1_value, sh1[v*SH_W+:SH_W], Z_OUT_W));
    always_comb if (checked) assert (!overflows(z2_value, sh2[v*SH_W+:SH_W], Z_OUT_W));
    always_comb if (checked) assert (!overflows(z3_value, sh3[v*SH_W+:SH_W], CHI2_OUT_W));
    always_comb if (checked) assert (!overflows(q11_value, -$signed(qs11[v*SH_W+:SH_W]), Q_OUT_W));
    always_comb if (checked) assert (!overflows(q12_value, -$signed(qs12[v*SH_W+:SH_W]), Q_OUT_W));
    always_comb if (checked) assert (!overflows(q22_value, -$signed(qs22[v*SH_W+:SH_W]), Q_OUT_W));

    // VACUITY
    // The longest left shift of f(N) y that the range of D allows is 29 bits.
    always_comb cover (checked && $signed(qs11[v*SH_W+:SH_W]) == -29);

    always_comb cover (checked && $signed(qs22[v*SH_W+:SH_W]) == -29);
  end

endmodule

bind mtf_kf_update mutant_m11_clamp_prop u_mutant_m11_clamp_prop (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_p      (in_p),
    .valid_pipe(valid_pipe),
    .gy1       ({g_view[1].u_view.s11_gy1, g_view[0].u_view.s11_gy1}),
    .sh1       ({g_view[1].u_view.s11_sh1, g_view[0].u_view.s11_sh1}),
    .gy2       ({g_view[1].u_view.s11_gy2, g_view[0].u_view.s11_gy2}),
    .sh2       ({g_view[1].u_view.s11_sh2, g_view[0].u_view.s11_sh2}),
    .gy3       ({g_view[1].u_view.s11_gy3, g_view[0].u_view.s11_gy3}),
    .sh3       ({g_view[1].u_view.s11_sh3, g_view[0].u_view.s11_sh3}),
    .ny11      ({g_view[1].u_view.s11_ny11, g_view[0].u_view.s11_ny11}),
    .qs11      ({g_view[1].u_view.s11_qs11, g_view[0].u_view.s11_qs11}),
    .ny12      ({g_view[1].u_view.s11_ny12, g_view[0].u_view.s11_ny12}),
    .qs12      ({g_view[1].u_view.s11_qs12, g_view[0].u_view.s11_qs12}),
    .ny22      ({g_view[1].u_view.s11_ny22, g_view[0].u_view.s11_ny22}),
    .qs22      ({g_view[1].u_view.s11_qs22, g_view[0].u_view.s11_qs22})
);
