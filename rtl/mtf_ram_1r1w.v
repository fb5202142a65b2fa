// Simple dual-port RAM with one write port and one registered read port on one clock.

module mtf_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         we,
    input  wire [$clog2(DEPTH) - 1 : 0] waddr,
    input  wire [        WIDTH - 1 : 0] wdata,
    input  wire                         re,
    input  wire [$clog2(DEPTH) - 1 : 0] raddr,
    output wire [        WIDTH - 1 : 0] rdata
);

  localparam integer KIND_FLOPS = 0;

`ifdef MTF_IHP_MACRO
  // MACRO CATALOGUE
  // The flow refuses an inferred memory above 4,096 bits, so every larger RAM
  // is tiled from the SG13G2 2P macro that gives the smallest total area.
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer N_KIND = 5;

  function integer kind_depth;
    input integer kind;
    case (kind)
      1: kind_depth = 64;
      2: kind_depth = 256;
      3: kind_depth = 256;
      4: kind_depth = 512;
      default: kind_depth = 1024;
    endcase
  endfunction

  function integer kind_width;
    input integer kind;
    kind_width = kind == 2 ? 16 : 32;
  endfunction

  function integer kind_area;  // um^2, from the LEF
    input integer kind;
    case (kind)
      1: kind_area = 52621;
      2: kind_area = 57521;
      3: kind_area = 96267;
      4: kind_area = 150650;
      default: kind_area = 264168;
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
        cost = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
            ((width + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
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

      // write port
      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // read port
      // A read of the address written in the same cycle returns the old word.
      // The read register is cleared by reset, although no user takes its
      // data before the first read. Synthesis can merge a user's select into
      // logic that a gate-level simulation resolves only for known data.
      always @(posedge clk) begin
        if (!rst_n) begin
          rdata_reg <= {WIDTH{1'b0}};
        end else if (re) begin
          rdata_reg <= mem[raddr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

`ifdef MTF_IHP_MACRO
  // MACRO TILES
  // Port A writes and port B reads. The macro does not resolve a read and a
  // write of one address in the same cycle, so the users must never issue
  // one (the model returns the old word).
  generate
    if (KIND != KIND_FLOPS) begin : g_macro
      localparam integer MACRO_DEPTH = kind_depth(KIND);
      localparam integer MACRO_WIDTH = kind_width(KIND);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer N_ROW = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer N_COLUMN = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = N_ROW > 1 ? $clog2(N_ROW) : 1;
      localparam integer PAD_W = N_COLUMN * MACRO_WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_waddr;
      wire [MACRO_ADDR_W-1:0] macro_raddr;
      wire [ROW_W-1:0] write_row;
      wire [ROW_W-1:0] read_row;
      wire [PAD_W-1:0] macro_wdata;
      wire [N_ROW*PAD_W-1:0] row_rdata;
      reg [ROW_W-1:0] read_row_reg;

      // address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
        assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
        assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_waddr[ADDR_W-1:0] = waddr;
        assign macro_raddr[ADDR_W-1:0] = raddr;
        assign write_row = {ROW_W{1'b0}};
        assign read_row = {ROW_W{1'b0}};
        if (MACRO_ADDR_W > ADDR_W) begin : g_addr_pad
          assign macro_waddr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
          assign macro_raddr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
        end
      end

      assign macro_wdata[WIDTH-1:0] = wdata;
      if (PAD_W > WIDTH) begin : g_pad
        assign macro_wdata[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // read row select
      always @(posedge clk) begin
        if (!rst_n) begin
          read_row_reg <= {ROW_W{1'b0}};
        end else if (re) begin
          read_row_reg <= read_row;
        end
      end

      assign rdata = row_rdata[read_row_reg*PAD_W+:WIDTH];

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < N_ROW; row_index = row_index + 1) begin : g_row
        wire write_select = we && write_row == row_index;
        wire read_select = re && read_row == row_index;

        for (column = 0; column < N_COLUMN; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] din = macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] dout;

          assign row_rdata[row_index*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH] = dout;

          if (KIND == 1) begin : g_64x32
            RM_IHPSG13_2P_64x32_c2 u_macro (
                .A_CLK (clk),
                .A_MEN (write_select),
                .A_WEN (1'b1),
                .A_REN (1'b0),
                .A_ADDR(macro_waddr),
                .A_DIN (din),
                .A_DLY (1'b1),
                .A_DOUT(),
                .B_CLK (clk),
                .B_MEN (read_select),
                .B_WEN (1'b0),
                .B_REN (1'b1),
                .B_ADDR(macro_raddr),
                .B_DIN ({MACRO_WIDTH{1'b0}}),
                .B_DLY (1'b1),
                .B_DOUT(dout)
            );
          end else if (KIND == 2) begin : g_256x16
            RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (write_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (read_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ({MACRO_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ({MACRO_WIDTH{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else if (KIND == 3) begin : g_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (write_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (read_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ({MACRO_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ({MACRO_WIDTH{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else if (KIND == 4) begin : g_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (write_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (read_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ({MACRO_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ({MACRO_WIDTH{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else begin : g_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (write_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (read_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ({MACRO_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ({MACRO_WIDTH{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end
        end
      end
    end
  endgenerate
`endif

endmodule
