// Candidate records with their per-layer phi windows, built from the final ranked list.

module mtf_ht_window (
    clk,
    rst_n,
    s_start,
    s_list,
    cfg_r_nom,
    cfg_ht_kr,
    cfg_collect_margin,
    m_records
);

  `include "mtf_defs.vh"

  localparam integer N_UNIT = 3;  // records built per cycle
  localparam integer N_STEP = (N_CAND + N_UNIT - 1) / N_UNIT;
  localparam integer STEP_W = N_STEP > 1 ? $clog2(N_STEP) : 1;
  localparam integer ITEM_W = CR_WIN_LSB;
  localparam integer KR_FRAC_W = 16;  // HT_KR fraction bits
  localparam integer PRODUCT_W = R_W + HT_KR_W;
  localparam integer LAYER_W = N_LAYER > 1 ? $clog2(N_LAYER) : 1;
  localparam integer EDGE_FRAC_W = 4;
  localparam integer EDGE_BIN_SHIFT = PHI_BIN_SHIFT + EDGE_FRAC_W;
  localparam integer OFFSET_W = COL_W + 1;  // column minus (N_COL/2 - 1), signed
  localparam integer SHIFT_W = OFFSET_W + INC_W + 1;  // offset times the nominal increment
  localparam integer HI_EXTRA_W = WIN16_W + 2;  // COLLECT_MARGIN + inc - 1, signed
  localparam integer LOWER_BASE_INT = N_COL / 2 - 1;
  localparam [OFFSET_W-1:0] LOWER_BASE = LOWER_BASE_INT[OFFSET_W-1:0];
  localparam integer BIN_CENTRE_INT = N_BIN / 2;
  localparam integer BIN_BELOW_CENTRE_INT = N_BIN / 2 - 1;
  localparam integer LAST_STEP_INT = N_STEP - 1;
  localparam integer LAST_LAYER_INT = N_LAYER - 1;
  localparam [BIN_W:0] BIN_CENTRE = BIN_CENTRE_INT[BIN_W:0];
  localparam [BIN_W:0] BIN_BELOW_CENTRE = BIN_BELOW_CENTRE_INT[BIN_W:0];
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INT[STEP_W-1:0];
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INT[LAYER_W-1:0];
  localparam [PRODUCT_W-1:0] ROUND_HALF = 1 << (KR_FRAC_W - 1);

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire s_start;
  input wire [N_CAND*ITEM_W-1:0] s_list;
  input wire [N_LAYER*R_W-1:0] cfg_r_nom;
  input wire [HT_KR_W-1:0] cfg_ht_kr;
  input wire [WIN16_W-1:0] cfg_collect_margin;
  output wire [N_CAND*CREC_W-1:0] m_records;

  // NOMINAL INCREMENTS
  // One multiplier visits the layers in turn, so an increment follows its registers within
  // 2 x N_LAYER cycles. The registers only change while no event is in flight.
  reg  [           LAYER_W-1:0] layer_reg;
  reg  [           LAYER_W-1:0] product_layer_reg;
  reg  [         PRODUCT_W-1:0] product_reg;
  reg  [     N_LAYER*INC_W-1:0] inc_reg;
  reg  [N_LAYER*HI_EXTRA_W-1:0] hi_extra_reg;

  wire [         PRODUCT_W-1:0] product_rounded = product_reg + ROUND_HALF;

  always @(posedge clk) begin
    if (!rst_n) begin
      layer_reg         <= {LAYER_W{1'b0}};
      product_layer_reg <= {LAYER_W{1'b0}};
    end else begin
      layer_reg         <= layer_reg == LAST_LAYER ? {LAYER_W{1'b0}} : layer_reg + 1'b1;
      product_layer_reg <= layer_reg;
    end
  end

  always @(posedge clk) begin : increments
    integer layer;
    product_reg <= cfg_r_nom[layer_reg*R_W+:R_W] * cfg_ht_kr;
    inc_reg[product_layer_reg*INC_W+:INC_W] <= product_rounded[KR_FRAC_W+:INC_W];
    for (layer = 0; layer < N_LAYER; layer = layer + 1) begin
      hi_extra_reg[layer*HI_EXTRA_W+:HI_EXTRA_W] <=
          {2'b00, cfg_collect_margin} + {{(HI_EXTRA_W - INC_W) {1'b0}}, inc_reg[layer*INC_W+:INC_W]}
          - 1'b1;
    end
  end

  wire unused_product = ^{
    product_rounded[KR_FRAC_W-1:0], product_rounded[PRODUCT_W-1:KR_FRAC_W+INC_W]
  };

  // STEPS
  reg busy_reg;
  reg [STEP_W-1:0] step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else if (s_start) begin
      busy_reg <= 1'b1;
      step_reg <= {STEP_W{1'b0}};
    end else if (busy_reg) begin
      busy_reg <= step_reg != LAST_STEP;
      step_reg <= step_reg + 1'b1;
    end
  end

  // PRODUCTS AND BASES
  // lo = (bin - 32) * 2^16 - M - (col - 15) * inc and hi = (bin - 31) * 2^16 + M + inc - 1
  // - (col - 15) * inc, with the shared term computed here by one small multiply.
  reg                              build_valid_reg;
  reg [                STEP_W-1:0] build_step_reg;
  reg [         N_UNIT*ITEM_W-1:0] build_item_reg;
  reg [          N_UNIT*WIN_W-1:0] build_lo_base_reg;
  reg [  N_UNIT*N_LAYER*WIN_W-1:0] build_hi_base_reg;
  reg [N_UNIT*N_LAYER*SHIFT_W-1:0] build_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      build_valid_reg <= 1'b0;
    end else begin
      build_valid_reg <= busy_reg;
    end
  end

  always @(posedge clk) begin : products
    integer unit;
    integer layer;
    integer place;
    reg [ITEM_W-1:0] item;
    reg signed [OFFSET_W-1:0] offset;
    reg signed [BIN_W+1:0] bin_from_centre;
    reg signed [BIN_W+1:0] next_from_centre;
    reg signed [WIN_W-1:0] bin_edge;
    reg signed [WIN_W-1:0] next_edge;
    build_step_reg <= step_reg;
    for (unit = 0; unit < N_UNIT; unit = unit + 1) begin
      place = step_reg * N_UNIT + unit;
      item  = {ITEM_W{1'b0}};
      if (place < N_CAND) begin
        item = s_list[place*ITEM_W+:ITEM_W];
      end
      offset = {1'b0, item[CR_COL_LSB+:COL_W]} - LOWER_BASE;
      bin_from_centre = {2'b00, item[CR_BIN_LSB+:BIN_W]} - {1'b0, BIN_CENTRE};
      next_from_centre = {2'b00, item[CR_BIN_LSB+:BIN_W]} - {1'b0, BIN_BELOW_CENTRE};
      bin_edge = {
        {(WIN_W - BIN_W - 2 - EDGE_BIN_SHIFT) {bin_from_centre[BIN_W+1]}},
        bin_from_centre,
        {EDGE_BIN_SHIFT{1'b0}}
      };
      next_edge = {
        {(WIN_W - BIN_W - 2 - EDGE_BIN_SHIFT) {next_from_centre[BIN_W+1]}},
        next_from_centre,
        {EDGE_BIN_SHIFT{1'b0}}
      };
      build_item_reg[unit*ITEM_W+:ITEM_W] <= item;
      build_lo_base_reg[unit*WIN_W+:WIN_W] <=
          bin_edge - {{(WIN_W - WIN16_W) {1'b0}}, cfg_collect_margin};
      for (layer = 0; layer < N_LAYER; layer = layer + 1) begin
        build_shift_reg[(unit*N_LAYER+layer)*SHIFT_W+:SHIFT_W] <= offset * $signed(
            {1'b0, inc_reg[layer*INC_W+:INC_W]}
        );
        build_hi_base_reg[(unit*N_LAYER+layer)*WIN_W+:WIN_W] <=
            next_edge + {
          {(WIN_W - HI_EXTRA_W) {hi_extra_reg[layer*HI_EXTRA_W+HI_EXTRA_W-1]}},
          hi_extra_reg[layer*HI_EXTRA_W+:HI_EXTRA_W]
        };
      end
    end
  end

  // RECORDS
  genvar record_slot;
  genvar record_layer;
  generate
    for (record_slot = 0; record_slot < N_CAND; record_slot = record_slot + 1) begin : gen_record
      localparam integer UNIT = record_slot % N_UNIT;
      localparam integer STEP_INT = record_slot / N_UNIT;
      localparam [STEP_W-1:0] STEP = STEP_INT[STEP_W-1:0];

      reg  [CREC_W-1:0] record_reg;
      wire [CREC_W-1:0] record;

      assign record[0+:ITEM_W] = build_item_reg[UNIT*ITEM_W+:ITEM_W];

      for (
          record_layer = 0; record_layer < N_LAYER; record_layer = record_layer + 1
      ) begin : gen_layer
        localparam integer PRODUCT = UNIT * N_LAYER + record_layer;

        wire [WIN_W-1:0] shift = {
          {(WIN_W - SHIFT_W) {build_shift_reg[PRODUCT*SHIFT_W+SHIFT_W-1]}},
          build_shift_reg[PRODUCT*SHIFT_W+:SHIFT_W]
        };

        assign record[CR_WIN_LSB+2*record_layer*WIN_W+:WIN_W] =
            build_lo_base_reg[UNIT*WIN_W+:WIN_W] - shift;
        assign record[CR_WIN_LSB+(2*record_layer+1)*WIN_W+:WIN_W] =
            build_hi_base_reg[PRODUCT*WIN_W+:WIN_W] - shift;
      end

      always @(posedge clk) begin
        if (build_valid_reg && build_step_reg == STEP) begin
          record_reg <= record;
        end
      end

      assign m_records[record_slot*CREC_W+:CREC_W] = record_reg;
    end
  endgenerate

endmodule
