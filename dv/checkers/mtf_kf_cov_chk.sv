// Bound assertions on every Kalman update: positive semidefinite covariance, flagged saturation.

module mtf_kf_cov_chk (
    clk,
    rst_n,
    out_valid,
    out_hit,
    out_p,
    out_sat,
    x_sat,
    range_error,
    recip_hit,
    recip_t0,
    recip_t1
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic out_valid;
  input logic out_hit;
  input logic [2*KF_PS_W-1:0] out_p;
  input logic out_sat;
  input logic [1:0] x_sat;
  input logic [1:0] range_error;
  input logic recip_hit;  // an update with a stub is in the reciprocal's Newton stage
  input logic [2*KF_RECIP_W-1:0] recip_t0;
  input logic [2*KF_RECIP_W-1:0] recip_t1;

  // COVARIANCE AFTER EVERY UPDATE
  // The margins of the update keep P11, P22 >= 2, Q12 >= 0 (unsigned) and
  // the determinant P11 P22 - Q12^2 >= 0, and D is a normalized float.
  logic [1:0] psd_ok;
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      logic [63:0] p11;
      logic [63:0] q12;
      logic [63:0] p22;
      logic [KF_FMANT_W-1:0] df;
      p11 = 64'(out_p[v*KF_PS_W+KF_PS_P11_LSB+:KF_P_W]);
      q12 = 64'(out_p[v*KF_PS_W+KF_PS_Q12_LSB+:KF_P_W]);
      p22 = 64'(out_p[v*KF_PS_W+KF_PS_P22_LSB+:KF_P_W]);
      df = out_p[v*KF_PS_W+KF_PS_DF_LSB+:KF_FMANT_W];
      psd_ok[v] = (p11 >= 2) && (p22 >= 2) && (p11 * p22 >= q12 * q12) && df[KF_FMANT_W-1];
    end
  end

  a_cov_psd :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_hit |-> (&psd_ok));

  // No clamp outside the range the arithmetic guarantees: S > 0, P and Q12
  // below 2^32, the determinant exponent inside its field.
  a_cov_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_hit |-> (range_error == 0));

  // RECIPROCAL SEED
  // The table keeps t - 2^33 inside bits [25:0] of t for both views.
  function automatic logic seed_ok(logic [2*KF_RECIP_W-1:0] t);
    longint error = longint'(t) - (longint'(1) <<< KF_RECIP_ONE);
    return (error >= -(longint'(1) <<< KF_NEWTON_SHIFT)) &&
        (error < (longint'(1) <<< KF_NEWTON_SHIFT));
  endfunction

  logic seeds_ok;
  assign seeds_ok = seed_ok(recip_t0) && seed_ok(recip_t1);

  a_recip_seed :
  assert property (@(posedge clk) disable iff (!rst_n) recip_hit |-> seeds_ok);

  // SATURATION FLAGGED
  a_sat_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) (x_sat != 0) |=> out_sat);

  c_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) x_sat != 0);

endmodule

bind mtf_kf_update mtf_kf_cov_chk u_mtf_kf_cov_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (out_valid),
    .out_hit    (out_hit),
    .out_p      (out_p),
    .out_sat    (out_sat),
    .x_sat      ({g_view[1].u_view.u_state.x_sat, g_view[0].u_view.u_state.x_sat}),
    .range_error(range_error),
    .recip_hit  (hit_pipe[6]),
    .recip_t0   (g_view[0].u_recip.product_t),
    .recip_t1   (g_view[1].u_recip.product_t)
);
