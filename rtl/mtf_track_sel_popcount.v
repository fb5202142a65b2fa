// Population count as a balanced adder tree.

module mtf_track_sel_popcount #(
    parameter integer WIDTH = 48
) (
    bits,
    count
);

  localparam integer LEVELS = WIDTH > 1 ? $clog2(WIDTH) : 1;
  localparam integer PADDED = 1 << LEVELS;
  localparam integer COUNT_W = $clog2(WIDTH + 1);
  localparam integer SUM_W = LEVELS + 1;

  input wire [WIDTH-1:0] bits;
  output wire [COUNT_W-1:0] count;

  // Heap order: node n adds nodes 2n + 1 and 2n + 2, leaves from PADDED - 1.
  // Upper sum bits that stay zero are removed by synthesis.
  wire [SUM_W-1:0] node[0:2*PADDED-2];

  genvar gn;
  generate
    for (gn = 0; gn < PADDED; gn = gn + 1) begin : g_leaf
      if (gn < WIDTH) begin : g_bit
        assign node[PADDED-1+gn] = {{(SUM_W - 1) {1'b0}}, bits[gn]};
      end else begin : g_pad
        assign node[PADDED-1+gn] = {SUM_W{1'b0}};
      end
    end
    for (gn = 0; gn < PADDED - 1; gn = gn + 1) begin : g_add
      assign node[gn] = node[2*gn+1] + node[2*gn+2];
    end
  endgenerate

  assign count = node[0][COUNT_W-1:0];

  // The padded tree has one more sum bit than the count needs
  generate
    if (COUNT_W < SUM_W) begin : g_trim
      wire unused_high = |node[0][SUM_W-1:COUNT_W];
    end
  endgenerate

endmodule
