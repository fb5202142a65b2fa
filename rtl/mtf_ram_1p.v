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
    output wire [        WIDTH - 1 : 0] rdata
);

  localparam integer KIND_FLOPS = 0;

`ifdef MTF_IHP_MACRO
  // MACRO CATALOGUE
  // The flow refuses an inferred memory above 4,096 bits, so every larger RAM
  // is tiled from the SG13G2 1P macro that gives the smallest total area.
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer N_KIND = 4;

  function integer kind_depth;
    input integer kind;
    case (kind)
      1: kind_depth = 64;
      2: kind_depth = 256;
      3: kind_depth = 512;
      default: kind_depth = 1024;
    endcase
  endfunction

  function integer kind_area;  // um^2, from the LEF
    input integer kind;
    case (kind)
      1: kind_area = 50489;
      2: kind_area = 93180;
      3: kind_area = 150102;
      default: kind_area = 263946;
    endcase
  endfunction

  function integer best_kind;
    input integer width;
    input integer depth;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_kind = 1;
      best_cost = 0;
      for (kind = 1; kind <= N_KIND; kind = kind + 1) begin
        cost = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) * ((width + 63) / 64) *
            kind_area(kind);
        if (best_cost == 0 || cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

  localparam integer KIND = WIDTH * DEPTH > FLOP_MAX_BITS ? best_kind(WIDTH, DEPTH) : KIND_FLOPS;
`else
  localparam integer KIND = KIND_FLOPS;
`endif

  // BEHAVIOURAL MODEL
  generate
    if (KIND == KIND_FLOPS) begin : g_flops
      reg [WIDTH - 1 : 0] mem[0 : DEPTH - 1];
      reg [WIDTH - 1 : 0] rdata_reg;

      // A write leaves rdata unchanged, as the macro port does.
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

`ifdef MTF_IHP_MACRO
  // MACRO TILES
  // The macro port reads only when it does not write (REN is the inverse of
  // WEN), which the flop model above follows.
  generate
    if (KIND != KIND_FLOPS) begin : g_macro
      localparam integer MACRO_DEPTH = kind_depth(KIND);
      localparam integer MACRO_WIDTH = 64;
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer N_ROW = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer N_COLUMN = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = N_ROW > 1 ? $clog2(N_ROW) : 1;
      localparam integer PAD_W = N_COLUMN * MACRO_WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row;
      wire [PAD_W-1:0] macro_wdata;
      wire [N_ROW*PAD_W-1:0] row_rdata;
      reg [ROW_W-1:0] read_row_reg;

      // address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr[ADDR_W-1:0] = addr;
        assign row = {ROW_W{1'b0}};
        if (MACRO_ADDR_W > ADDR_W) begin : g_addr_pad
          assign macro_addr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
        end
      end

      assign macro_wdata[WIDTH-1:0] = wdata;
      if (PAD_W > WIDTH) begin : g_pad
        assign macro_wdata[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // read row select
      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      assign rdata = row_rdata[read_row_reg*PAD_W+:WIDTH];

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < N_ROW; row_index = row_index + 1) begin : g_row
        wire select = en && row == row_index;

        for (column = 0; column < N_COLUMN; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] din = macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] dout;

          assign row_rdata[row_index*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH] = dout;

          if (KIND == 1) begin : g_64x64
            RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (select),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else if (KIND == 2) begin : g_256x64
            RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (select),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else if (KIND == 3) begin : g_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (select),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else begin : g_1024x64
            RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (select),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end
        end
      end
    end
  endgenerate
`endif

endmodule
