// Single-port RAM with a registered read port.

module mtf_ram_1p #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input  wire                         clk,
    input  wire                         en,
    input  wire                         we,
    input  wire [$clog2(DEPTH) - 1 : 0] addr,
    input  wire [        WIDTH - 1 : 0] wdata,
    output reg  [        WIDTH - 1 : 0] rdata
);

  reg [WIDTH - 1 : 0] mem[0 : DEPTH - 1];

  // Read-first: a write returns the old word on rdata in the same cycle.
  always @(posedge clk) begin
    if (en) begin
      rdata <= mem[addr];
      if (we) begin
        mem[addr] <= wdata;
      end
    end
  end

endmodule
