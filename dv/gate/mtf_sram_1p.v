// SG13G2 single-port SRAM macros on the project's own model, for gate-level simulation.

`timescale 1ns / 10ps

module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 5:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  mtf_sram_model #(
      .WIDTH(64),
      .DEPTH(64)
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
      .b_clk    (1'b0),
      .b_men    (1'b0),
      .b_wen    (1'b0),
      .b_ren    (1'b0),
      .b_addr   ({6{1'b0}}),
      .b_din    ({64{1'b0}}),
      .b_bm     ({64{1'b0}}),
      .b_bist_en(1'b0),
      .b_dout   ()
  );

endmodule

module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  mtf_sram_model #(
      .WIDTH(64),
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
      .b_clk    (1'b0),
      .b_men    (1'b0),
      .b_wen    (1'b0),
      .b_ren    (1'b0),
      .b_addr   ({8{1'b0}}),
      .b_din    ({64{1'b0}}),
      .b_bm     ({64{1'b0}}),
      .b_bist_en(1'b0),
      .b_dout   ()
  );

endmodule

module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  mtf_sram_model #(
      .WIDTH(64),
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
      .b_clk    (1'b0),
      .b_men    (1'b0),
      .b_wen    (1'b0),
      .b_ren    (1'b0),
      .b_addr   ({9{1'b0}}),
      .b_din    ({64{1'b0}}),
      .b_bm     ({64{1'b0}}),
      .b_bist_en(1'b0),
      .b_dout   ()
  );

endmodule

module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 9:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 9:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  mtf_sram_model #(
      .WIDTH(64),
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
      .b_clk    (1'b0),
      .b_men    (1'b0),
      .b_wen    (1'b0),
      .b_ren    (1'b0),
      .b_addr   ({10{1'b0}}),
      .b_din    ({64{1'b0}}),
      .b_bm     ({64{1'b0}}),
      .b_bist_en(1'b0),
      .b_dout   ()
  );

endmodule
