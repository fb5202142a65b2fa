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
  localparam integer L_W = $clog2(KF_S_W);

  genvar v;

  // SHARED PIPELINE
  reg [KF_UPD_LAT-1:0] valid_pipe;
  reg [KF_UPD_LAT-1:0] hit_pipe;
  reg [R_W-1:0] a_pipe[1:KF_X_LATE];
  reg [PHI_W-1:0] phi_pipe[1:KF_X_LATE+1];
  reg [Z_W-1:0] z_pipe[1:KF_X_LATE+1];
  reg sat_pipe[KF_X_LATE+1:KF_UPD_LAT];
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
    for (k = KF_X_LATE + 2; k <= KF_UPD_LAT; k = k + 1) begin
      sat_pipe[k] <= sat_pipe[k-1];
    end
  end

  // gain and covariance shifts share the reciprocal exponent
  wire [2*KF_RECIP_W-1:0] recip_y;
  wire [2*L_W-1:0] recip_l;
  wire [1:0] view_sat;
  wire [1:0] range_error;  // observed by the bound covariance checker
  wire unused_range_error;

  assign unused_range_error = ^range_error;

  // VIEWS
  generate
    for (v = 0; v < 2; v = v + 1) begin : g_view
      localparam integer VAR_SHIFT = (v == 0) ? KF_VAR_SHIFT_RPHI : KF_VAR_SHIFT_RZ;

      wire [ PHI_W-1:0] meas;
      wire [KF_S_W-1:0] s_value;

      if (v == 0) begin : g_meas_phi
        assign meas = phi_pipe[KF_X_LATE+1];
      end else begin : g_meas_z
        assign meas = {{(PHI_W - Z_W) {z_pipe[KF_X_LATE+1][Z_W-1]}}, z_pipe[KF_X_LATE+1]};
      end

      mtf_kf_view #(
          .VAR_SHIFT(VAR_SHIFT)
      ) u_view (
          .clk            (clk),
          .in_a           (in_a),
          .s2_a           (a_pipe[2]),
          .s4_a           (a_pipe[KF_X_LATE]),
          .in_p           (in_p[v*KF_PS_W+:KF_PS_W]),
          .in_vr          (in_vr[v*KF_VR_W+:KF_VR_W]),
          .in_x           (in_x[v*KF_XS_W+:KF_XS_W]),
          .s5_meas        (meas),
          .s12_hit        (hit_pipe[KF_UPD_LAT-2]),
          .s5_s           (s_value),
          .recip_y        (recip_y[v*KF_RECIP_W+:KF_RECIP_W]),
          .recip_l        (recip_l[v*L_W+:L_W]),
          .out_p          (out_p[v*KF_PS_W+:KF_PS_W]),
          .out_x          (out_x[v*KF_XS_W+:KF_XS_W]),
          .out_range_error(range_error[v]),
          .out_sat        (view_sat[v])
      );

      mtf_kf_recip u_recip (
          .clk     (clk),
          .in_value(s_value),
          .out_y   (recip_y[v*KF_RECIP_W+:KF_RECIP_W]),
          .out_l   (recip_l[v*L_W+:L_W])
      );
    end
  endgenerate

  // OUTPUTS
  // The saturation of the views is registered in the views, so out_sat
  // combines three flops.
  assign out_valid = valid_pipe[KF_UPD_LAT-1];
  assign out_hit   = hit_pipe[KF_UPD_LAT-1];
  assign out_sat   = sat_pipe[KF_UPD_LAT] || (|view_sat);

endmodule
