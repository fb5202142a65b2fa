// Threshold and neighbour suppression of one Hough column.

module mtf_ht_suppress (
    thresh,
    cur_count,
    earlier_count,
    later_count,
    extra_count,
    kept
);

  `include "mtf_defs.vh"

  localparam integer CELL_COUNT_W = CR_WIN_LSB - CR_COUNT_LSB;
  localparam integer COUNT_COL_W = N_BIN * CELL_COUNT_W;

  // PORTS
  input wire [CELL_COUNT_W-1:0] thresh;
  input wire [COUNT_COL_W-1:0] cur_count;
  input wire [COUNT_COL_W-1:0] earlier_count;  // neighbour column earlier in the scan
  input wire [COUNT_COL_W-1:0] later_count;  // neighbour column later in the scan
  input wire [COUNT_COL_W-1:0] extra_count;  // second later neighbour, zero when there is none
  output wire [N_BIN-1:0] kept;

  // Bins outside the array read as empty.
  wire [COUNT_COL_W+2*CELL_COUNT_W-1:0] earlier_pad = {
    {CELL_COUNT_W{1'b0}}, earlier_count, {CELL_COUNT_W{1'b0}}
  };
  wire [COUNT_COL_W+2*CELL_COUNT_W-1:0] later_pad = {
    {CELL_COUNT_W{1'b0}}, later_count, {CELL_COUNT_W{1'b0}}
  };
  wire [COUNT_COL_W+2*CELL_COUNT_W-1:0] extra_pad = {
    {CELL_COUNT_W{1'b0}}, extra_count, {CELL_COUNT_W{1'b0}}
  };
  wire [COUNT_COL_W+2*CELL_COUNT_W-1:0] cur_pad = {
    {CELL_COUNT_W{1'b0}}, cur_count, {CELL_COUNT_W{1'b0}}
  };

  // CELLS
  // A neighbour with an earlier key (earlier column, or the bin below in this column) wins
  // ties, and one with a later key needs a greater count. A zero count is never kept, so an
  // empty or missing neighbour never suppresses.
  genvar bin;
  generate
    for (bin = 0; bin < N_BIN; bin = bin + 1) begin : gen_bin
      wire [CELL_COUNT_W-1:0] count = cur_count[bin*CELL_COUNT_W+:CELL_COUNT_W];
      wire [CELL_COUNT_W-1:0] below = cur_pad[bin*CELL_COUNT_W+:CELL_COUNT_W];
      wire [CELL_COUNT_W-1:0] above = cur_pad[(bin+2)*CELL_COUNT_W+:CELL_COUNT_W];
      wire [3*CELL_COUNT_W-1:0] earlier = earlier_pad[bin*CELL_COUNT_W+:3*CELL_COUNT_W];
      wire [3*CELL_COUNT_W-1:0] later = later_pad[bin*CELL_COUNT_W+:3*CELL_COUNT_W];
      wire [3*CELL_COUNT_W-1:0] extra = extra_pad[bin*CELL_COUNT_W+:3*CELL_COUNT_W];

      wire earlier_wins = earlier[0+:CELL_COUNT_W] >= count ||
          earlier[CELL_COUNT_W+:CELL_COUNT_W] >= count ||
          earlier[2*CELL_COUNT_W+:CELL_COUNT_W] >= count || below >= count;
      wire later_wins = later[0+:CELL_COUNT_W] > count ||
          later[CELL_COUNT_W+:CELL_COUNT_W] > count ||
          later[2*CELL_COUNT_W+:CELL_COUNT_W] > count || extra[0+:CELL_COUNT_W] > count ||
          extra[CELL_COUNT_W+:CELL_COUNT_W] > count ||
          extra[2*CELL_COUNT_W+:CELL_COUNT_W] > count || above > count;

      assign kept[bin] = count != 0 && count >= thresh && !earlier_wins && !later_wins;
    end
  endgenerate

endmodule
