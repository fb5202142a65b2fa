// Simple dual-port RAM with one write port and one registered read port on one clock.

module mtf_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input  wire                         clk,
    input  wire                         we,
    input  wire [$clog2(DEPTH) - 1 : 0] waddr,
    input  wire [        WIDTH - 1 : 0] wdata,
    input  wire                         re,
    input  wire [$clog2(DEPTH) - 1 : 0] raddr,
    output reg  [        WIDTH - 1 : 0] rdata
);

  reg [WIDTH - 1 : 0] mem[0 : DEPTH - 1];

  // WRITE PORT
  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // READ PORT
  // A read of the address written in the same cycle returns the old word.
  always @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
