// Geometry lookup and conversion of raw stubs to global coordinates.

module mtf_stub_fmt (
    clk,
    rst_n,
    s_raw_valid,
    s_raw_stub,
    s_raw_start,
    s_raw_tag,
    cfg_bank_owner,
    cfg_bend_win,
    cfg_ht_kr,
    geo_req,
    geo_we,
    geo_addr,
    geo_wdata,
    geo_ack,
    geo_rdata,
    m_fs_valid,
    m_fs_stub,
    m_fs_start,
    m_fs_tag,
    m_fs_drop
);

  `include "mtf_defs.vh"

  // The wide bend lies above the module ID, so the raw stub reaches it.
  localparam integer OWNER_W = 4;
  localparam integer ENTRY_W = $clog2(GEO_BANK_DEPTH);
  localparam integer MODULE_BANK_W = GEO_ADDR_W - ENTRY_W;
  localparam integer BANK_SEL_W = $clog2(N_GEO_BANK);
  localparam integer PHI_PROD_W = STRIP_W + GEO_DPHI_W;
  localparam integer Z_PROD_W = SEG_W + GEO_DZ_W;
  localparam integer BEND_PROD_W = BEND_W + GEO_BSCALE_W;
  localparam integer INC_PROD_W = R_W + HT_KR_W;
  localparam integer INC_FRAC = 16;  // r * HT_KR carries 16 extra fraction bits
  localparam integer COL_FRAC = 6;  // BSCALE and BEND_WIN are in 1/64 column
  localparam integer BEND_SUM_W = BEND_PROD_W + 2;
  localparam integer BEND_LIMIT_W = BEND_WIN_W + 2;
  localparam integer CENTRE = (N_COL / 2) << COL_FRAC;
  localparam integer COL_MAX = N_COL - 1;
  localparam [BEND_LIMIT_W-1:0] BEND_CENTRE = CENTRE[BEND_LIMIT_W-1:0];
  localparam [COL_W-1:0] COL_LAST = COL_MAX[COL_W-1:0];
  localparam [MODULE_BANK_W:0] BANK_COUNT = N_GEO_BANK[MODULE_BANK_W:0];

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [N_LANE-1:0] s_raw_valid;
  input wire [N_LANE*RAW_STUB_W-1:0] s_raw_stub;
  input wire s_raw_start;
  input wire [TAG_W-1:0] s_raw_tag;
  input wire [N_GEO_BANK*OWNER_W-1:0] cfg_bank_owner;
  input wire [N_LAYER*BEND_WIN_W-1:0] cfg_bend_win;
  input wire [HT_KR_W-1:0] cfg_ht_kr;
  input wire geo_req;
  input wire geo_we;
  input wire [GEO_ADDR_W-1:0] geo_addr;
  input wire [GEO_W-1:0] geo_wdata;
  output wire geo_ack;
  output wire [GEO_W-1:0] geo_rdata;
  output wire [N_LANE-1:0] m_fs_valid;
  output wire [N_LANE*FSTUB_W-1:0] m_fs_stub;
  output wire m_fs_start;
  output wire [TAG_W-1:0] m_fs_tag;
  output wire [N_LANE-1:0] m_fs_drop;


  // LOOKUP REQUESTS
  // A bank serves only its owner, so at most one lane addresses it per cycle.
  reg [MODULE_BANK_W-1:0] module_bank[0:N_LANE-1];
  reg [N_LANE-1:0] owned;
  reg [N_LANE-1:0] lookup;
  reg [N_GEO_BANK-1:0] bank_lookup;
  reg [ENTRY_W-1:0] bank_entry[0:N_GEO_BANK-1];

  always @* begin : p_lookup
    integer lane;
    integer bank;

    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      module_bank[lane] = s_raw_stub[lane*RAW_STUB_W+STUB_MODULE_LSB+ENTRY_W+:MODULE_BANK_W];
      owned[lane] = 1'b0;
      for (bank = 0; bank < N_GEO_BANK; bank = bank + 1) begin
        if (module_bank[lane] == bank[MODULE_BANK_W-1:0] &&
            cfg_bank_owner[bank*OWNER_W+:OWNER_W] == lane[OWNER_W-1:0]) begin
          owned[lane] = 1'b1;
        end
      end
      lookup[lane] = s_raw_valid[lane] & owned[lane];
    end
    for (bank = 0; bank < N_GEO_BANK; bank = bank + 1) begin
      bank_lookup[bank] = 1'b0;
      bank_entry[bank]  = {ENTRY_W{1'b0}};
      for (lane = 0; lane < N_LANE; lane = lane + 1) begin
        if (lookup[lane] && module_bank[lane] == bank[MODULE_BANK_W-1:0]) begin
          bank_lookup[bank] = 1'b1;
          bank_entry[bank]  = bank_entry[bank] | s_raw_stub[lane*RAW_STUB_W+STUB_MODULE_LSB+:ENTRY_W];
        end
      end
    end
  end

  // TABLE PORT
  // A request takes the first cycle in which its bank has no lookup. The
  // access and its acknowledge each take one cycle, and the request is not
  // taken again while they are under way.
  wire [MODULE_BANK_W-1:0] geo_bank = geo_addr[GEO_ADDR_W-1:ENTRY_W];
  wire geo_in_range = {1'b0, geo_bank} < BANK_COUNT;
  reg geo_issue_reg;
  reg geo_skip_reg;
  reg geo_ack_reg;
  reg [BANK_SEL_W-1:0] geo_bank_reg;
  reg [GEO_W-1:0] geo_rdata_reg;
  wire geo_idle = geo_req & ~geo_issue_reg & ~geo_ack_reg;
  wire geo_go = geo_idle & geo_in_range & ~bank_lookup[geo_bank[BANK_SEL_W-1:0]];
  wire geo_skip = geo_idle & ~geo_in_range;

  // GEOMETRY BANKS
  wire [GEO_W-1:0] bank_rdata[0:N_GEO_BANK-1];

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < N_GEO_BANK; bank_index = bank_index + 1) begin : g_bank
      wire geo_here = geo_go & (geo_bank == bank_index);

      mtf_ram_1p #(
          .WIDTH(GEO_W),
          .DEPTH(GEO_BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (bank_lookup[bank_index] | geo_here),
          .we   (geo_here & geo_we),
          .addr (bank_lookup[bank_index] ? bank_entry[bank_index] : geo_addr[ENTRY_W-1:0]),
          .wdata(geo_wdata),
          .rdata(bank_rdata[bank_index])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      geo_issue_reg <= 1'b0;
      geo_skip_reg  <= 1'b0;
      geo_ack_reg   <= 1'b0;
    end else begin
      geo_issue_reg <= geo_go | geo_skip;
      geo_skip_reg  <= geo_skip;
      geo_ack_reg   <= geo_issue_reg;
    end
    if (geo_go) begin
      geo_bank_reg <= geo_bank[BANK_SEL_W-1:0];
    end
    if (geo_issue_reg) begin
      geo_rdata_reg <= geo_skip_reg ? {GEO_W{1'b0}} : bank_rdata[geo_bank_reg];
    end
  end

  // BEND WINDOW LIMITS
  // Derived once per layer so that the window edges cost one add per stub.
  // The lower limit is signed because a window wider than the centre takes
  // it below column zero, in the small sizes in particular.
  reg signed [BEND_LIMIT_W:0] bend_lo_reg[0:N_LAYER-1];
  reg [BEND_LIMIT_W-1:0] bend_hi_reg[0:N_LAYER-1];

  always @(posedge clk) begin : p_bend_limits
    integer layer;

    for (layer = 0; layer < N_LAYER; layer = layer + 1) begin
      bend_lo_reg[layer] <= $signed({1'b0, BEND_CENTRE}) -
          $signed({3'b000, cfg_bend_win[layer*BEND_WIN_W+:BEND_WIN_W]});
      bend_hi_reg[layer] <= BEND_CENTRE + {2'b00, cfg_bend_win[layer*BEND_WIN_W+:BEND_WIN_W]};
    end
  end

  // STAGE B: RAM READ
  reg [N_LANE-1:0] b_lookup_reg;
  reg [N_LANE-1:0] b_drop_reg;
  reg [MODULE_BANK_W-1:0] b_bank_reg[0:N_LANE-1];
  reg [RAW_STUB_W-1:0] b_stub_reg[0:N_LANE-1];

  always @(posedge clk) begin : p_stage_b
    integer lane;

    if (!rst_n) begin
      b_lookup_reg <= {N_LANE{1'b0}};
      b_drop_reg   <= {N_LANE{1'b0}};
    end else begin
      b_lookup_reg <= lookup;
      b_drop_reg   <= s_raw_valid & ~owned;
    end
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      b_bank_reg[lane] <= module_bank[lane];
      b_stub_reg[lane] <= s_raw_stub[lane*RAW_STUB_W+:RAW_STUB_W];
    end
  end

  // STAGE C: ENTRY SELECT
  reg [GEO_W-1:0] lane_entry[0:N_LANE-1];
  reg [N_LANE-1:0] c_valid_reg;
  reg [N_LANE-1:0] c_drop_reg;
  reg [GEO_W-1:0] c_entry_reg[0:N_LANE-1];
  reg [RAW_STUB_W-1:0] c_stub_reg[0:N_LANE-1];

  always @* begin : p_entry_mux
    integer lane;
    integer bank;

    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      lane_entry[lane] = {GEO_W{1'b0}};
      for (bank = 0; bank < N_GEO_BANK; bank = bank + 1) begin
        if (b_bank_reg[lane] == bank[MODULE_BANK_W-1:0]) begin
          lane_entry[lane] = bank_rdata[bank];
        end
      end
    end
  end

  always @(posedge clk) begin : p_stage_c
    integer lane;

    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      if (!rst_n) begin
        c_valid_reg[lane] <= 1'b0;
        c_drop_reg[lane]  <= 1'b0;
      end else begin
        c_valid_reg[lane] <= b_lookup_reg[lane] & lane_entry[lane][GEO_VALID_BIT];
        c_drop_reg[lane]  <= b_drop_reg[lane] | (b_lookup_reg[lane] & ~lane_entry[lane][GEO_VALID_BIT]);
      end
      c_entry_reg[lane] <= lane_entry[lane];
      c_stub_reg[lane]  <= b_stub_reg[lane];
    end
  end

  // STAGE D: PRODUCTS
  reg [N_LANE-1:0] d_valid_reg;
  reg [N_LANE-1:0] d_drop_reg;
  reg [PHI_PROD_W-1:0] d_phi_prod_reg[0:N_LANE-1];
  reg [Z_PROD_W-1:0] d_z_prod_reg[0:N_LANE-1];
  reg signed [BEND_PROD_W-1:0] d_bend_prod_reg[0:N_LANE-1];
  reg [INC_PROD_W-1:0] d_inc_prod_reg[0:N_LANE-1];
  reg [PHI_W-1:0] d_phi_ref_reg[0:N_LANE-1];
  reg [Z_W-1:0] d_z_ref_reg[0:N_LANE-1];
  reg [R_W-1:0] d_r_reg[0:N_LANE-1];
  reg [N_LANE-1:0] d_ovl_reg;

  always @(posedge clk) begin : p_stage_d
    integer lane;

    if (!rst_n) begin
      d_valid_reg <= {N_LANE{1'b0}};
      d_drop_reg  <= {N_LANE{1'b0}};
    end else begin
      d_valid_reg <= c_valid_reg;
      d_drop_reg  <= c_drop_reg;
    end
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      d_phi_prod_reg[lane] <= c_stub_reg[lane][STUB_STRIP_LSB+:STRIP_W] *
          c_entry_reg[lane][GEO_DPHI_LSB+:GEO_DPHI_W];
      d_z_prod_reg[lane] <= c_stub_reg[lane][STUB_SEG_LSB+:SEG_W] *
          c_entry_reg[lane][GEO_DZ_LSB+:GEO_DZ_W];
      d_bend_prod_reg[lane] <= $signed(
          c_stub_reg[lane][STUB_BEND_LSB+:BEND_W]
      ) * $signed(
          c_entry_reg[lane][GEO_BSCALE_LSB+:GEO_BSCALE_W]
      );
      d_inc_prod_reg[lane] <= c_entry_reg[lane][GEO_R_LSB+:R_W] * cfg_ht_kr;
      d_phi_ref_reg[lane] <= c_entry_reg[lane][GEO_PHI_REF_LSB+:PHI_W];
      d_z_ref_reg[lane] <= c_entry_reg[lane][GEO_ZREF_LSB+:Z_W];
      d_r_reg[lane] <= c_entry_reg[lane][GEO_R_LSB+:R_W];
      d_ovl_reg[lane] <= |c_entry_reg[lane][GEO_OVL_LSB+:2];
    end
  end

  // STAGE E: SUMS AND COLUMN WINDOW
  // Rounding half up enters each sum as a carry, so it costs no add.
  reg [PHI_W-1:0] phi;
  reg [INC_W-1:0] inc;
  reg unused_product_bits;
  reg signed [BEND_SUM_W-1:0] lo_sum;
  reg signed [BEND_SUM_W-1:0] hi_sum;
  reg lo_neg;
  reg lo_over;
  reg hi_neg;
  reg hi_over;
  reg [COL_W-1:0] col_lo;
  reg [COL_W-1:0] col_hi;
  reg [FSTUB_W-1:0] fs_next[0:N_LANE-1];

  always @* begin : p_sums
    integer lane;

    unused_product_bits = 1'b0;
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      phi = d_phi_ref_reg[lane] +
          {{(PHI_W + GEO_DPHI_FRAC - PHI_PROD_W) {1'b0}}, d_phi_prod_reg[lane][PHI_PROD_W-1:GEO_DPHI_FRAC]} +
          {{(PHI_W - 1) {1'b0}}, d_phi_prod_reg[lane][GEO_DPHI_FRAC-1]};
      inc = d_inc_prod_reg[lane][INC_FRAC+:INC_W] +
          {{(INC_W - 1) {1'b0}}, d_inc_prod_reg[lane][INC_FRAC-1]};
      unused_product_bits = unused_product_bits ^ (^{d_phi_prod_reg[lane][GEO_DPHI_FRAC-2:0],
          d_inc_prod_reg[lane][INC_PROD_W-1:INC_FRAC+INC_W], d_inc_prod_reg[lane][INC_FRAC-2:0]});
      lo_sum = {{2{d_bend_prod_reg[lane][BEND_PROD_W-1]}}, d_bend_prod_reg[lane]} +
          {{(BEND_SUM_W - BEND_LIMIT_W - 1) {bend_lo_reg[lane/LANES_PER_LAYER][BEND_LIMIT_W]}},
          bend_lo_reg[lane/LANES_PER_LAYER]};
      hi_sum = {{2{d_bend_prod_reg[lane][BEND_PROD_W-1]}}, d_bend_prod_reg[lane]} +
          $signed({{(BEND_SUM_W - BEND_LIMIT_W) {1'b0}}, bend_hi_reg[lane/LANES_PER_LAYER]});

      lo_neg = lo_sum[BEND_SUM_W-1];
      lo_over = ~lo_neg & (|lo_sum[BEND_SUM_W-2:COL_FRAC+COL_W]);
      hi_neg = hi_sum[BEND_SUM_W-1];
      hi_over = ~hi_neg & (|hi_sum[BEND_SUM_W-2:COL_FRAC+COL_W]);
      col_lo = lo_neg ? {COL_W{1'b0}} : (lo_over ? COL_LAST : lo_sum[COL_FRAC+:COL_W]);
      col_hi = hi_neg ? {COL_W{1'b0}} : (hi_over ? COL_LAST : hi_sum[COL_FRAC+:COL_W]);

      fs_next[lane] = {FSTUB_W{1'b0}};
      fs_next[lane][FS_PHI_LSB+:PHI_W] = phi;
      fs_next[lane][FS_R_LSB+:R_W] = d_r_reg[lane];
      fs_next[lane][FS_Z_LSB+:Z_W] = d_z_ref_reg[lane] + d_z_prod_reg[lane][Z_W-1:0];
      fs_next[lane][FS_INC_LSB+:INC_W] = inc;
      fs_next[lane][FS_COL_LO_LSB+:COL_W] = col_lo;
      fs_next[lane][FS_COL_HI_LSB+:COL_W] = col_hi;
      fs_next[lane][FS_WIN_VALID_BIT] = ~lo_over & ~hi_neg;
      fs_next[lane][FS_OVL_BIT] = d_ovl_reg[lane];
    end
  end

  reg [N_LANE-1:0] fs_valid_reg;
  reg [N_LANE-1:0] fs_drop_reg;
  reg [N_LANE*FSTUB_W-1:0] fs_stub_reg;

  always @(posedge clk) begin : p_stage_e
    integer lane;

    if (!rst_n) begin
      fs_valid_reg <= {N_LANE{1'b0}};
      fs_drop_reg  <= {N_LANE{1'b0}};
    end else begin
      fs_valid_reg <= d_valid_reg;
      fs_drop_reg  <= d_drop_reg;
    end
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      fs_stub_reg[lane*FSTUB_W+:FSTUB_W] <= fs_next[lane];
    end
  end

  // EVENT MARKER
  reg [L_FMT-1:0] start_pipe_reg;
  reg [TAG_W-1:0] tag_pipe_reg[0:L_FMT-1];

  always @(posedge clk) begin : p_marker
    integer stage;

    if (!rst_n) begin
      start_pipe_reg <= {L_FMT{1'b0}};
      for (stage = 0; stage < L_FMT; stage = stage + 1) begin
        tag_pipe_reg[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      start_pipe_reg  <= {start_pipe_reg[L_FMT-2:0], s_raw_start};
      tag_pipe_reg[0] <= s_raw_tag;
      for (stage = 1; stage < L_FMT; stage = stage + 1) begin
        tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
      end
    end
  end

  // OUTPUTS
  assign geo_ack = geo_ack_reg;
  assign geo_rdata = geo_rdata_reg;
  assign m_fs_valid = fs_valid_reg;
  assign m_fs_stub = fs_stub_reg;
  assign m_fs_start = start_pipe_reg[L_FMT-1];
  assign m_fs_tag = tag_pipe_reg[L_FMT-1];
  assign m_fs_drop = fs_drop_reg;

endmodule
