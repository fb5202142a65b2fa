// Counts the Kalman updates whose r-phi x1 gain is shifted left, for the top bench.

package mtf_kf_shift_pkg;
  int unsigned rphi_x1_up;  // left-shifted x1 gains above zero
  int unsigned rphi_x1_down;  // and below zero
endpackage

module mtf_kf_shift_mon (
    clk,
    rst_n,
    stage_valid,
    stage_hit,
    gy1,
    sh1
);

  `include "mtf_defs.vh"

  localparam integer GY_W = KF_FMANT_W + KF_RECIP_W + 2;
  localparam integer SH_W = 10;

  input logic clk;
  input logic rst_n;
  input logic stage_valid;
  input logic stage_hit;
  input logic [GY_W-1:0] gy1;
  input logic [SH_W-1:0] sh1;

  // sh1 is 1 - n for the round(g y, n) of the architecture notes, so a left
  // shift (n < 0) has sh1 of 2 or more. Both updates of kf_sat_gain_shift
  // with n = -1 in the model show sh1 = 2 and the model's g y here.
  always @(posedge clk)
    if (rst_n && stage_valid && stage_hit && $signed(sh1) > 1 && gy1 != '0) begin
      if (gy1[GY_W-1]) mtf_kf_shift_pkg::rphi_x1_down++;
      else mtf_kf_shift_pkg::rphi_x1_up++;
      $display("NOTE %m: r-phi x1 gain %0d with sh1 %0d at %0t", $signed(gy1), $signed(sh1),
               $time);
    end

endmodule

// Stage 11 of view 0 (r-phi), as in mtf_kf_clamp_chk
bind mtf_kf_update mtf_kf_shift_mon u_mtf_kf_shift_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .stage_valid(valid_pipe[10]),
    .stage_hit  (hit_pipe[10]),
    .gy1        (g_view[0].u_view.s11_gy1),
    .sh1        (g_view[0].u_view.s11_sh1)
);
