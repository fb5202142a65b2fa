// Pipelined reciprocal of a positive integer from a seed table and one Newton step.

module mtf_kf_recip (
    clk,
    in_value,
    out_y,
    out_l
);

  `include "mtf_kf_recip_table.vh"
  `include "mtf_defs.vh"

  localparam integer L_W = $clog2(KF_S_W);
  localparam integer MANT_W = KF_RECIP_W;  // normalized operand, 2^16 <= s < 2^17
  localparam integer TOP = MANT_W - 1;
  localparam integer T_W = 2 * MANT_W;
  localparam integer D_W = KF_NEWTON_SHIFT + 1 - KF_RECIP_INDEX_W;  // t - 2^33 >>> 8
  localparam integer P_W = MANT_W + 1 + D_W;
  localparam integer SUM_W = MANT_W + KF_NEWTON_SHIFT + 2;
  localparam integer Y_MAX = (1 << KF_RECIP_W) - 1;

  // PORTS
  input wire clk;
  input wire [KF_S_W-1:0] in_value;
  output wire [KF_RECIP_W-1:0] out_y;
  output wire [L_W-1:0] out_l;

  // STAGE 1: NORMALIZE
  reg [L_W-1:0] top_bit;
  reg [KF_S_W-1:0] shifted;
  integer i;

  always @* begin
    top_bit = {L_W{1'b0}};
    for (i = 0; i < KF_S_W; i = i + 1) begin
      if (in_value[i]) begin
        top_bit = i[L_W-1:0];
      end
    end
    if (top_bit >= TOP[L_W-1:0]) begin
      shifted = in_value >> (top_bit - TOP[L_W-1:0]);
    end else begin
      shifted = in_value << (TOP[L_W-1:0] - top_bit);
    end
  end

  reg [MANT_W-1:0] s1_mant;
  reg [L_W-1:0] s1_l;

  always @(posedge clk) begin
    s1_mant <= shifted[MANT_W-1:0];
    s1_l <= top_bit;
  end

  // STAGE 2: SEED TABLE
  reg [MANT_W-1:0] s2_mant;
  reg [KF_RECIP_W-1:0] s2_seed;
  reg [L_W-1:0] s2_l;

  always @(posedge clk) begin
    s2_mant <= s1_mant;
    s2_seed <= kf_recip_seed(s1_mant[TOP-1-:KF_RECIP_INDEX_W]);
    s2_l <= s1_l;
  end

  // STAGE 3: t = s * y0
  // The seed is within 2^-9, so t - 2^33 fits in bits [25:0] of t.
  wire [T_W-1:0] product_t;
  reg signed [D_W-1:0] s3_d;
  reg [KF_RECIP_W-1:0] s3_seed;
  reg [L_W-1:0] s3_l;

  assign product_t = s2_mant * s2_seed;

  always @(posedge clk) begin
    s3_d <= product_t[KF_NEWTON_SHIFT:KF_RECIP_INDEX_W];
    s3_seed <= s2_seed;
    s3_l <= s2_l;
  end

  // STAGE 4: y0 * d
  wire signed [P_W-1:0] product_p;
  reg signed [P_W-1:0] s4_p;
  reg [KF_RECIP_W-1:0] s4_seed;
  reg [L_W-1:0] s4_l;

  assign product_p = $signed({1'b0, s3_seed}) * s3_d;

  always @(posedge clk) begin
    s4_p <= product_p;
    s4_seed <= s3_seed;
    s4_l <= s3_l;
  end

  // STAGE 5: y = (2^25 y0 + 2^24 - y0 d) >>> 25, clamped
  wire signed [SUM_W-1:0] newton_sum;
  wire signed [SUM_W-KF_NEWTON_SHIFT-1:0] newton_y;
  reg [KF_RECIP_W-1:0] s5_y;
  reg [L_W-1:0] s5_l;

  assign newton_sum = $signed(
      {2'b00, s4_seed, {KF_NEWTON_SHIFT{1'b0}}}
  ) + $signed(
      {{(SUM_W - KF_NEWTON_SHIFT) {1'b0}}, 1'b1, {(KF_NEWTON_SHIFT - 1) {1'b0}}}
  ) - {{(SUM_W - P_W) {s4_p[P_W-1]}}, s4_p};
  assign newton_y = newton_sum[SUM_W-1:KF_NEWTON_SHIFT];

  always @(posedge clk) begin
    if (newton_y > $signed(Y_MAX[SUM_W-KF_NEWTON_SHIFT-1:0])) begin
      s5_y <= Y_MAX[KF_RECIP_W-1:0];
    end else begin
      s5_y <= newton_y[KF_RECIP_W-1:0];
    end
    s5_l <= s4_l;
  end

  wire unused_bits;
  assign unused_bits = ^{shifted[KF_S_W-1:MANT_W], product_t[T_W-1:KF_NEWTON_SHIFT+1],
                         product_t[KF_RECIP_INDEX_W-1:0], newton_sum[KF_NEWTON_SHIFT-1:0]};

  assign out_y = s5_y;
  assign out_l = s5_l;

endmodule
