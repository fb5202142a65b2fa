// Behavioural model of an SG13G2 SRAM macro with ports A and B.

`timescale 1ns / 10ps

module mtf_sram_model #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 64
) (
    a_clk,
    a_men,
    a_wen,
    a_ren,
    a_addr,
    a_din,
    a_bm,
    a_bist_en,
    a_dout,
    b_clk,
    b_men,
    b_wen,
    b_ren,
    b_addr,
    b_din,
    b_bm,
    b_bist_en,
    b_dout
);

  localparam integer ADDR_W = $clog2(DEPTH);

  input wire a_clk;
  input wire a_men;
  input wire a_wen;
  input wire a_ren;
  input wire [ADDR_W-1:0] a_addr;
  input wire [WIDTH-1:0] a_din;
  input wire [WIDTH-1:0] a_bm;
  input wire a_bist_en;
  output reg [WIDTH-1:0] a_dout;
  input wire b_clk;
  input wire b_men;
  input wire b_wen;
  input wire b_ren;
  input wire [ADDR_W-1:0] b_addr;
  input wire [WIDTH-1:0] b_din;
  input wire [WIDTH-1:0] b_bm;
  input wire b_bist_en;
  output reg [WIDTH-1:0] b_dout;

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  // ACCESS
  // An unknown enable or address spoils the read data and, when a write may
  // happen, the addressed word, so that X cannot pass through unseen. The
  // BIST port is tied off in the RAM wrappers and reads as X when enabled.
  task automatic access;
    input men;
    input wen;
    input ren;
    input [ADDR_W-1:0] addr;
    input [WIDTH-1:0] din;
    input [WIDTH-1:0] bm;
    input bist_en;
    output [WIDTH-1:0] dout;
    output update;
    reg [WIDTH-1:0] word;
    begin
      update = 1'b0;
      dout   = {WIDTH{1'bx}};
      if (bist_en === 1'b0 && men === 1'b0) begin
        update = 1'b0;
      end else if (bist_en !== 1'b0 || men !== 1'b1 || wen === 1'bx || ren === 1'bx ||
                   ^addr === 1'bx) begin
        if (wen !== 1'b0 && ^addr !== 1'bx) begin
          memory[addr] = {WIDTH{1'bx}};
        end
        update = 1'b1;
      end else begin
        word = memory[addr];
        if (wen) begin
          word = (word & ~bm) | (din & bm);
          memory[addr] = word;
        end
        dout   = word;
        update = ren;
      end
    end
  endtask

  reg [WIDTH-1:0] a_word;
  reg a_update;
  reg [WIDTH-1:0] b_word;
  reg b_update;

  always @(posedge a_clk) begin
    access (a_men, a_wen, a_ren, a_addr, a_din, a_bm, a_bist_en, a_word, a_update);
    if (a_update) begin
      a_dout <= a_word;
    end
  end

  always @(posedge b_clk) begin
    access (b_men, b_wen, b_ren, b_addr, b_din, b_bm, b_bist_en, b_word, b_update);
    if (b_update) begin
      b_dout <= b_word;
    end
  end

endmodule
