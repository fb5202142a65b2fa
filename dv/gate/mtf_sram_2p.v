// SG13G2 two-port SRAM macros on the project's own model, for gate-level simulation.

`timescale 1ns / 10ps

module RM_IHPSG13_2P_256x16_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire [15:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 7:0] B_ADDR,
    input  wire [15:0] B_DIN,
    input  wire        B_DLY,
    output wire [15:0] B_DOUT,
    input  wire [15:0] B_BM,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 7:0] B_BIST_ADDR,
    input  wire [15:0] B_BIST_DIN,
    input  wire [15:0] B_BIST_BM
);

  mtf_sram_model #(
      .WIDTH(16),
      .DEPTH(256)
  ) u_model (
      .a_clk    (A_CLK),
      .a_men    (A_MEN),
      .a_wen    (A_WEN),
      .a_ren    (A_REN),
      .a_addr   (A_ADDR),
      .a_din    (A_DIN),
      .a_bm     (A_BM),
      .a_bist_en(A_BIST_EN),
      .a_dout   (A_DOUT),
      .b_clk    (B_CLK),
      .b_men    (B_MEN),
      .b_wen    (B_WEN),
      .b_ren    (B_REN),
      .b_addr   (B_ADDR),
      .b_din    (B_DIN),
      .b_bm     (B_BM),
      .b_bist_en(B_BIST_EN),
      .b_dout   (B_DOUT)
  );

endmodule

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire [31:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 7:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT,
    input  wire [31:0] B_BM,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 7:0] B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);

  mtf_sram_model #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_model (
      .a_clk    (A_CLK),
      .a_men    (A_MEN),
      .a_wen    (A_WEN),
      .a_ren    (A_REN),
      .a_addr   (A_ADDR),
      .a_din    (A_DIN),
      .a_bm     (A_BM),
      .a_bist_en(A_BIST_EN),
      .a_dout   (A_DOUT),
      .b_clk    (B_CLK),
      .b_men    (B_MEN),
      .b_wen    (B_WEN),
      .b_ren    (B_REN),
      .b_addr   (B_ADDR),
      .b_din    (B_DIN),
      .b_bm     (B_BM),
      .b_bist_en(B_BIST_EN),
      .b_dout   (B_DOUT)
  );

endmodule

module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire [31:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 8:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT,
    input  wire [31:0] B_BM,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 8:0] B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);

  mtf_sram_model #(
      .WIDTH(32),
      .DEPTH(512)
  ) u_model (
      .a_clk    (A_CLK),
      .a_men    (A_MEN),
      .a_wen    (A_WEN),
      .a_ren    (A_REN),
      .a_addr   (A_ADDR),
      .a_din    (A_DIN),
      .a_bm     (A_BM),
      .a_bist_en(A_BIST_EN),
      .a_dout   (A_DOUT),
      .b_clk    (B_CLK),
      .b_men    (B_MEN),
      .b_wen    (B_WEN),
      .b_ren    (B_REN),
      .b_addr   (B_ADDR),
      .b_din    (B_DIN),
      .b_bm     (B_BM),
      .b_bist_en(B_BIST_EN),
      .b_dout   (B_DOUT)
  );

endmodule

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire [31:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 9:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT,
    input  wire [31:0] B_BM,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 9:0] B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);

  mtf_sram_model #(
      .WIDTH(32),
      .DEPTH(1024)
  ) u_model (
      .a_clk    (A_CLK),
      .a_men    (A_MEN),
      .a_wen    (A_WEN),
      .a_ren    (A_REN),
      .a_addr   (A_ADDR),
      .a_din    (A_DIN),
      .a_bm     (A_BM),
      .a_bist_en(A_BIST_EN),
      .a_dout   (A_DOUT),
      .b_clk    (B_CLK),
      .b_men    (B_MEN),
      .b_wen    (B_WEN),
      .b_ren    (B_REN),
      .b_addr   (B_ADDR),
      .b_din    (B_DIN),
      .b_bm     (B_BM),
      .b_bist_en(B_BIST_EN),
      .b_dout   (B_DOUT)
  );

endmodule

// The smallest two-port macro has no bit mask and no BIST port.
module RM_IHPSG13_2P_64x32_c2 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 5:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT
);

  mtf_sram_model #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_model (
      .a_clk    (A_CLK),
      .a_men    (A_MEN),
      .a_wen    (A_WEN),
      .a_ren    (A_REN),
      .a_addr   (A_ADDR),
      .a_din    (A_DIN),
      .a_bm     ({32{1'b1}}),
      .a_bist_en(1'b0),
      .a_dout   (A_DOUT),
      .b_clk    (B_CLK),
      .b_men    (B_MEN),
      .b_wen    (B_WEN),
      .b_ren    (B_REN),
      .b_addr   (B_ADDR),
      .b_din    (B_DIN),
      .b_bm     ({32{1'b1}}),
      .b_bist_en(1'b0),
      .b_dout   (B_DOUT)
  );

endmodule
