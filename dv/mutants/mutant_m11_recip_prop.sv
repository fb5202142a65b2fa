// Bound of the Kalman reciprocal that limits the rise of D in one update.

module mutant_m11_recip_prop (
    clk,
    in_value,
    out_y,
    out_l
);

  `include "mtf_defs.vh"

  localparam integer L_W = $clog2(KF_S_W);
  localparam integer LAT = 5;  // in_value to out_y
  localparam integer S_MIN = (1 << KF_VAR_SHIFT_RPHI) - 3;  // V - 3 for the smallest V
  localparam integer WIDE = 96;

  input logic clk;
  input logic [KF_S_W-1:0] in_value;
  input logic [KF_RECIP_W-1:0] out_y;
  input logic [L_W-1:0] out_l;

  // OPERAND OF THE RESULT
  logic [KF_S_W-1:0] value_pipe[1:LAT];
  logic [LAT:0] filled_reg = '0;

  always_ff @(posedge clk) begin
    value_pipe[1] <= in_value;
    for (int k = 2; k <= LAT; k++) value_pipe[k] <= value_pipe[k-1];
    filled_reg <= {filled_reg[LAT-1:0], 1'b1};
  end

  // RISE OF D
  // For S >= V - 3 an update scales D by V y 2^-(L+17), which is at most
  // (S + 3) y 2^-(L+17). That must stay within 65/64.
  logic [WIDE-1:0] scaled;
  logic [WIDE-1:0] limit;
  logic checked;

  assign scaled  = 64 * (WIDE'(value_pipe[LAT]) + 3) * WIDE'(out_y);
  assign limit   = WIDE'(65) << (out_l + KF_RECIP_W);
  assign checked = filled_reg[LAT-1] && value_pipe[LAT] >= S_MIN;

  always_comb if (checked) assert (scaled <= limit);

  // NORMALIZED RESULT
  // M11_step.sby assumes both for every S.
  always_comb if (filled_reg[LAT-1]) assert (out_y[KF_RECIP_W-1]);

  always_comb if (filled_reg[LAT-1] && value_pipe[LAT] != 0) assert (value_pipe[LAT] >> out_l == 1);

  always_comb if (filled_reg[LAT-1]) assert (out_l < KF_S_W);

  // VACUITY
  always_comb cover (checked && value_pipe[LAT] == S_MIN);

  always_comb cover (checked && value_pipe[LAT] >= (1 << (KF_S_W - 1)));

endmodule

bind mtf_kf_recip mutant_m11_recip_prop u_mutant_m11_recip_prop (
    .clk     (clk),
    .in_value(in_value),
    .out_y   (out_y),
    .out_l   (out_l)
);
