// Largest window of the vertex histogram, one comparison level per cycle.

module mtf_z0_hist_peak (
    clk,
    s_count,
    s_window,
    m_sum,
    m_bin
);

  `include "mtf_defs.vh"

  // Key of a window: its sum, then its centre bin. A full tie keeps the
  // left, lower window.
  localparam integer KEY_W = 2 * VTX_SUM_W;
  localparam integer N_NODE = 2 * VTX_N_BIN - 1;

  // PORTS
  input wire clk;
  input wire [VTX_N_BIN*VTX_SUM_W-1:0] s_count;
  input wire [VTX_N_BIN*VTX_SUM_W-1:0] s_window;
  output wire [VTX_SUM_W-1:0] m_sum;
  output wire [VTX_BIN_W-1:0] m_bin;

  // TREE
  // Heap order: node n (1 to N_NODE) sits at slice n - 1 and has the
  // children 2n and 2n + 1. Nodes VTX_N_BIN and above are the windows.
  wire [N_NODE*KEY_W-1:0] key;
  wire [N_NODE*VTX_BIN_W-1:0] bin;

  genvar gn;
  generate
    for (gn = 1; gn <= N_NODE; gn = gn + 1) begin : g_node
      if (gn >= VTX_N_BIN) begin : g_window
        localparam integer WINDOW = gn - VTX_N_BIN;

        assign key[(gn-1)*KEY_W+:KEY_W] = {
          s_window[(gn-VTX_N_BIN)*VTX_SUM_W+:VTX_SUM_W],
          s_count[(gn-VTX_N_BIN)*VTX_SUM_W+:VTX_SUM_W]
        };
        assign bin[(gn-1)*VTX_BIN_W+:VTX_BIN_W] = WINDOW[VTX_BIN_W-1:0];
      end else begin : g_compare
        reg [KEY_W-1:0] key_reg;
        reg [VTX_BIN_W-1:0] bin_reg;

        wire [KEY_W-1:0] left = key[(2*gn-1)*KEY_W+:KEY_W];
        wire [KEY_W-1:0] right = key[2*gn*KEY_W+:KEY_W];
        wire right_wins = right > left;

        always @(posedge clk) begin
          key_reg <= right_wins ? right : left;
          bin_reg <= right_wins ? bin[2*gn*VTX_BIN_W+:VTX_BIN_W] : bin[(2*gn-1)*VTX_BIN_W+:VTX_BIN_W];
        end

        assign key[(gn-1)*KEY_W+:KEY_W] = key_reg;
        assign bin[(gn-1)*VTX_BIN_W+:VTX_BIN_W] = bin_reg;
      end
    end
  endgenerate

  wire unused_root_count = |key[VTX_SUM_W-1:0];

  assign m_sum = key[KEY_W-1:VTX_SUM_W];
  assign m_bin = bin[VTX_BIN_W-1:0];

endmodule
