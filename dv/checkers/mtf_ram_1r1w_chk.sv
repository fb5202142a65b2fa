// Bound assertion of mtf_ram_1r1w: no read and write of one address in the same cycle.

module mtf_ram_1r1w_chk #(
    parameter integer ADDR_W = 6
) (
    input logic clk,
    input logic we,
    input logic [ADDR_W-1:0] waddr,
    input logic re,
    input logic [ADDR_W-1:0] raddr
);

  // POWER-UP
  // The wrapper resets only its read register, and the enables of its users
  // hold power-up values until their synchronous reset has passed the reset
  // synchronizer.
  // The check therefore starts at the fifth rising edge. Every bench holds
  // its resets low from time zero for at least four edges.
  localparam integer SETTLE_EDGES = 4;

  int unsigned edges = 0;

  always @(posedge clk) begin
    if (edges < SETTLE_EDGES) edges <= edges + 1;
  end

  // PORT COLLISION
  // The 2P macros give undefined read data for a read of the address written
  // in the same cycle, where the flop model returns the old word.
  a_read_write_apart :
  assert property (@(posedge clk) disable iff (edges < SETTLE_EDGES) !(we && re && waddr == raddr))
  else $error("read and write of address %0d in one cycle", $sampled(raddr));

endmodule

bind mtf_ram_1r1w mtf_ram_1r1w_chk #(
    .ADDR_W($clog2(DEPTH))
) u_mtf_ram_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
