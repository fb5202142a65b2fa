// Bound assertions on the left shifts of the Kalman update: no 64-bit overflow, D in range, S at least V - 3.

module mtf_kf_clamp_chk (
    clk,
    rst_n,
    in_valid,
    in_p,
    in_vr,
    valid_pipe,
    hit_pipe,
    s_value,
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
  localparam integer S_STAGE = 5;  // S is registered in stage 5

  // D at most 1.5 times its seed value 2^62
  localparam logic signed [KF_EXP_W-1:0] D_EXP_MAX = KF_D0_EXP[KF_EXP_W-1:0];
  localparam [KF_FMANT_W-1:0] D_MANT_MAX = 3 << (KF_FMANT_W - 2);

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [2*KF_PS_W-1:0] in_p;
  input logic [2*KF_VR_W-1:0] in_vr;
  input logic [KF_UPD_LAT-1:0] valid_pipe;
  input logic [KF_UPD_LAT-1:0] hit_pipe;
  input logic [2*KF_S_W-1:0] s_value;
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

  // INPUT STATE
  // The formal proof of the shifts (dv/mutants/M11.sby) assumes this, and
  // M11_engine.sby derives it from the rise per update while S >= V - 3.
  logic state_ok;
  assign state_ok = d_in_range(in_p[0+:KF_PS_W]) && d_in_range(in_p[KF_PS_W+:KF_PS_W]);

  a_d_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> state_ok);

  // S AGAINST V
  // The rise of D in one update is bounded only while S >= V - 3
  // (dv/mutants/M11_recip.sby, M11_step.sby), which needs a positive
  // semidefinite P.
  logic [2*KF_VR_W-1:0] vr_pipe[1:S_STAGE];
  logic [1:0] s_floor;

  always_ff @(posedge clk) begin
    vr_pipe[1] <= in_vr;
    for (int k = 2; k <= S_STAGE; k++) vr_pipe[k] <= vr_pipe[k-1];
  end

  always_comb begin
    s_floor[0] = 64'(s_value[0+:KF_S_W]) + 3 >=
        64'(vr_pipe[S_STAGE][0+:KF_VR_W]) << KF_VAR_SHIFT_RPHI;
    s_floor[1] = 64'(s_value[KF_S_W+:KF_S_W]) + 3 >=
        64'(vr_pipe[S_STAGE][KF_VR_W+:KF_VR_W]) << KF_VAR_SHIFT_RZ;
  end

  a_s_floor :
  assert property (@(posedge clk) disable iff (!rst_n) hit_pipe[S_STAGE-1] |-> (&s_floor));

  // NO OVERFLOW
  logic [1:0] shifts_fit;
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      shifts_fit[v] = !overflows(64'($signed(gy1[v*GY_W+:GY_W])), sh1[v*SH_W+:SH_W], Z_OUT_W) &&
          !overflows(64'($signed(gy2[v*GY_W+:GY_W])), sh2[v*SH_W+:SH_W], Z_OUT_W) &&
          !overflows(64'(gy3[v*NY_W+:NY_W]), sh3[v*SH_W+:SH_W], CHI2_OUT_W) &&
          !overflows(64'(ny11[v*NY_W+:NY_W]), -$signed(qs11[v*SH_W+:SH_W]), Q_OUT_W) &&
          !overflows(64'(ny12[v*NY_W+:NY_W]), -$signed(qs12[v*SH_W+:SH_W]), Q_OUT_W) &&
          !overflows(64'(ny22[v*NY_W+:NY_W]), -$signed(qs22[v*SH_W+:SH_W]), Q_OUT_W);
    end
  end

  a_shift_fits :
  assert property (@(posedge clk) disable iff (!rst_n) valid_pipe[STAGE] |-> (&shifts_fit));

endmodule

bind mtf_kf_update mtf_kf_clamp_chk u_mtf_kf_clamp_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_p      (in_p),
    .in_vr     (in_vr),
    .valid_pipe(valid_pipe),
    .hit_pipe  (hit_pipe),
    .s_value   ({g_view[1].s_value, g_view[0].s_value}),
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
