// APB4 register file: configuration, scattering table, geometry window, counters and status.

module mtf_regs (
    clk,
    presetn,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    cfg_en,
    cfg_relock,
    cfg_ht_thresh,
    cfg_min_layers,
    cfg_chi2_cut,
    cfg_z0_win,
    cfg_cot_win,
    cfg_collect_margin,
    cfg_ht_kr,
    cfg_kf_kr,
    cfg_bank_owner,
    cfg_r_nom,
    cfg_bend_win,
    cfg_z_win,
    cfg_var_phi,
    cfg_var_z,
    cfg_inv_dr,
    cfg_ms,
    cfg_vtx_bin_shift,
    cfg_vtx_min_layers,
    cfg_vtx_win,
    cfg_vtx_min_sum,
    cfg_vtx_weight,
    geo_req,
    geo_we,
    geo_addr,
    geo_wdata,
    geo_ack,
    geo_rdata,
    stat_release,
    stat_late,
    slot_locked,
    close_valid,
    close_tag,
    close_status,
    stat_stub_drop,
    stat_cand_ovf,
    stat_list_full_valid,
    stat_list_full_count,
    stat_fit_drop,
    stat_sat,
    stat_track_ovf,
    stat_trunc,
    stat_evt_drop,
    stat_abort,
    stat_track_sent,
    stat_vtx
);

  `include "mtf_defs.vh"

  localparam integer CNT_W = 32;
  localparam integer N_EVENT_CNT = 10;
  localparam integer N_CNT = N_EVENT_CNT + N_LANE;
  localparam integer OWNER_W = N_GEO_BANK * 4;
  localparam integer MS_INDEX_W = $clog2(N_MS);
  localparam integer MS_COL_BITS = $clog2(MS_COL_STRIDE);
  localparam integer MS_LAYER_BITS = 9 - MS_COL_BITS;  // layer field up to paddr[11]
  localparam integer MS_RZ_W = 16;  // r-z entry in every build
  localparam integer PAIR_W = (N_PAIR > 1) ? $clog2(N_PAIR) : 1;
  localparam integer CNT_INDEX_W = $clog2(N_CNT);
  localparam [2:0] LAYER_LIMIT = N_LAYER[2:0];
  localparam [5:0] PAIR_LIMIT = N_PAIR[5:0];
  localparam [MS_LAYER_BITS-1:0] MS_LAYER_LIMIT = N_LAYER[MS_LAYER_BITS-1:0];
  localparam [MS_COL_BITS:0] MS_COL_LIMIT = N_COL[MS_COL_BITS:0];
  localparam [GEO_ADDR_W:0] GEO_LIMIT = N_GEO[GEO_ADDR_W:0];
  localparam [31:0] GEO_STAGE1_RSVD = 32'd1 << (GEO_RSVD_BIT - 32);
  localparam [5:0] EVENT_CNT_LIMIT = N_EVENT_CNT[5:0];
  localparam [5:0] LANE_CNT_LIMIT = N_LANE[5:0];
  localparam [CNT_INDEX_W-1:0] LANE_CNT_BASE = N_EVENT_CNT[CNT_INDEX_W-1:0];

  // REGISTER MAP (byte addresses)
  localparam [APB_ADDR_W-1:0] A_ID = 15'h000;
  localparam [APB_ADDR_W-1:0] A_CTRL = 15'h004;
  localparam [APB_ADDR_W-1:0] A_STATUS = 15'h008;
  localparam [APB_ADDR_W-1:0] A_IRQ_EN = 15'h00C;
  localparam [APB_ADDR_W-1:0] A_HT_THRESH = 15'h010;
  localparam [APB_ADDR_W-1:0] A_MIN_LAYERS = 15'h014;
  localparam [APB_ADDR_W-1:0] A_CHI2_CUT = 15'h018;
  localparam [APB_ADDR_W-1:0] A_Z0_WIN = 15'h01C;
  localparam [APB_ADDR_W-1:0] A_COT_WIN = 15'h020;
  localparam [APB_ADDR_W-1:0] A_COLLECT_MARGIN = 15'h024;
  localparam [APB_ADDR_W-1:0] A_HT_KR = 15'h028;
  localparam [APB_ADDR_W-1:0] A_KF_KR = 15'h02C;
  localparam [APB_ADDR_W-1:0] A_BANK_OWNER0 = 15'h040;
  localparam [APB_ADDR_W-1:0] A_BANK_OWNER1 = 15'h044;
  localparam [APB_ADDR_W-1:0] A_SLOT_STATUS = 15'h048;
  localparam [APB_ADDR_W-1:0] A_EVENT_CNT = 15'h050;  // 0x050 + 4 n, n < N_EVENT_CNT
  localparam [APB_ADDR_W-1:0] A_LANE_ERR_CNT = 15'h080;  // 0x080 + 4 i
  localparam [APB_ADDR_W-1:0] A_LAYER = 15'h100;  // 0x100 + 32 l + 4 f
  localparam [APB_ADDR_W-1:0] A_INV_DR = 15'h200;  // 0x200 + 4 p
  localparam [APB_ADDR_W-1:0] A_VTX_BIN_SHIFT = 15'h300;
  localparam [APB_ADDR_W-1:0] A_VTX_MIN_LAYERS = 15'h304;
  localparam [APB_ADDR_W-1:0] A_VTX_WIN = 15'h308;
  localparam [APB_ADDR_W-1:0] A_VTX_MIN_SUM = 15'h30C;
  localparam [APB_ADDR_W-1:0] A_VTX_WEIGHT = 15'h340;  // 0x340 + 4 j
  localparam [APB_ADDR_W-1:0] A_MS = 15'h1000;  // 0x1000 + 8 (MS_COL_STRIDE l + c) + 4 v
  localparam [APB_ADDR_W-1:0] A_GEO = 15'h4000;  // 0x4000 + 16 e + 4 w

  // Per-layer fields
  localparam [2:0] F_R_NOM = 3'd0;
  localparam [2:0] F_BEND_WIN = 3'd1;
  localparam [2:0] F_Z_WIN = 3'd2;
  localparam [2:0] F_VAR_PHI = 3'd3;
  localparam [2:0] F_VAR_Z = 3'd4;

  // Reset values and legal ranges
`ifdef MTF_WIDE
  localparam [31:0] ID_VALUE = 32'h4D54_4657;
`else
  localparam [31:0] ID_VALUE = 32'h4D54_4631;
`endif
  localparam integer HT_THRESH_DEFAULT = (N_LAYER < 5) ? N_LAYER : 5;
  localparam integer MIN_LAYERS_DEFAULT = (N_LAYER < 4) ? N_LAYER : 4;
  localparam [2:0] HT_THRESH_RESET = HT_THRESH_DEFAULT[2:0];
  localparam [2:0] MIN_LAYERS_RESET = MIN_LAYERS_DEFAULT[2:0];
  localparam [CHI2_CUT_W-1:0] CHI2_CUT_RESET = 9'd511;
  localparam [WIN16_W-1:0] Z0_WIN_RESET = 16'd4800;
  localparam [WIN16_W-1:0] COT_WIN_RESET = 16'd8192;
  localparam [BEND_WIN_W-1:0] BEND_WIN_RESET = 10'd64;
  localparam [WIN16_W-1:0] Z_WIN_RESET = 16'd160;
  localparam [2:0] HT_THRESH_MIN = 3'd1;
  localparam [2:0] HT_THRESH_MAX = N_LAYER[2:0];
  localparam [2:0] MIN_LAYERS_MIN = 3'd2;
  localparam [2:0] MIN_LAYERS_MAX = N_LAYER[2:0];
  localparam [VTX_SHIFT_W-1:0] VTX_SHIFT_RESET = 4'd6;
  localparam [VTX_SHIFT_W-1:0] VTX_SHIFT_LOW = VTX_SHIFT_MIN[VTX_SHIFT_W-1:0];
  localparam [VTX_SHIFT_W-1:0] VTX_SHIFT_HIGH = VTX_SHIFT_MAX[VTX_SHIFT_W-1:0];
  localparam [VTX_LAYERS_W-1:0] VTX_LAYERS_RESET = MIN_LAYERS_DEFAULT[VTX_LAYERS_W-1:0];
  localparam [VTX_LAYERS_W-1:0] VTX_LAYERS_LOW = MIN_LAYERS_MIN;
  localparam [VTX_LAYERS_W-1:0] VTX_LAYERS_HIGH = N_LAYER[VTX_LAYERS_W-1:0];
  localparam [VTX_WIN_W-1:0] VTX_WIN_RESET = 16'd96;
  localparam [VTX_SUM_W-1:0] VTX_MIN_SUM_RESET = 13'd1;
  localparam [VTX_SUM_W-1:0] VTX_SUM_HIGH = VTX_SUM_MAX[VTX_SUM_W-1:0];

  // Vertex weights round(192 / (2 i + 1)) up to 100, entry 4 j + n in byte n of word j
  localparam [VTX_N_WEIGHT*VTX_WEIGHT_W-1:0] VTX_WEIGHT_RESET = {
    32'h0303_0303,  // entries 31 to 28: 3 3 3 3
    32'h0304_0404,  // 4 4 4 3
    32'h0404_0405,  // 4 4 4 5
    32'h0505_0506,  // 5 5 5 6
    32'h0607_0708,  // 6 7 7 8
    32'h0809_0A0B,  // 8 9 10 11
    32'h0D0F_1115,  // 13 15 17 21
    32'h1B26_4064  // entries 3 to 0: 27 38 64 100
  };

  // Bits of an MS word above the r-z entry, none in the default build. They
  // are reserved in an r-z word, so they read as zero and never reach the engines.
  localparam [31:0] MS_RZ_CLEAR = ((32'd1 << MS_ENTRY_W) - 32'd1) ^ ((32'd1 << MS_RZ_W) - 32'd1);
  localparam [MS_ENTRY_W-1:0] MS_RZ_KEEP = ~MS_RZ_CLEAR[MS_ENTRY_W-1:0];

  // STATUS and IRQ_EN bits in use
  localparam [31:0] STATUS_MASK = {7'd0, 9'h1FF, {(16 - N_LANE) {1'b0}}, {N_LANE{1'b1}}};

  // Geometry window states
  localparam [1:0] GEO_IDLE = 2'd0;
  localparam [1:0] GEO_WAIT = 2'd1;  // request held until acknowledged
  localparam [1:0] GEO_DONE = 2'd2;  // transfer completes

  // PORTS
  input wire clk;
  input wire presetn;
  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output reg [31:0] prdata;
  output wire pready;
  output reg pslverr;
  output reg irq;
  // configuration
  output reg cfg_en;
  output reg cfg_relock;
  output reg [2:0] cfg_ht_thresh;
  output reg [2:0] cfg_min_layers;
  output reg [CHI2_CUT_W-1:0] cfg_chi2_cut;
  output reg [WIN16_W-1:0] cfg_z0_win;
  output reg [WIN16_W-1:0] cfg_cot_win;
  output reg [WIN16_W-1:0] cfg_collect_margin;
  output reg [HT_KR_W-1:0] cfg_ht_kr;
  output reg [HT_KR_W-1:0] cfg_kf_kr;
  output reg [OWNER_W-1:0] cfg_bank_owner;
  output wire [N_LAYER*R_W-1:0] cfg_r_nom;
  output wire [N_LAYER*BEND_WIN_W-1:0] cfg_bend_win;
  output wire [N_LAYER*WIN16_W-1:0] cfg_z_win;
  output wire [N_LAYER*VAR_W-1:0] cfg_var_phi;
  output wire [N_LAYER*VAR_W-1:0] cfg_var_z;
  output wire [N_PAIR*INV_DR_W-1:0] cfg_inv_dr;
  output wire [N_MS*MS_ENTRY_W-1:0] cfg_ms;
  output reg [VTX_SHIFT_W-1:0] cfg_vtx_bin_shift;
  output reg [VTX_LAYERS_W-1:0] cfg_vtx_min_layers;
  output reg [VTX_WIN_W-1:0] cfg_vtx_win;
  output reg [VTX_SUM_W-1:0] cfg_vtx_min_sum;
  output wire [VTX_N_WEIGHT*VTX_WEIGHT_W-1:0] cfg_vtx_weight;
  // geometry table port
  output wire geo_req;
  output reg geo_we;
  output reg [GEO_ADDR_W-1:0] geo_addr;
  output reg [GEO_W-1:0] geo_wdata;
  input wire geo_ack;
  input wire [GEO_W-1:0] geo_rdata;
  // statistics
  input wire stat_release;
  input wire [N_LANE-1:0] stat_late;
  input wire slot_locked;
  input wire close_valid;
  input wire [TAG_W-1:0] close_tag;
  input wire [N_LANE*LSTAT_W-1:0] close_status;
  input wire [N_LANE-1:0] stat_stub_drop;
  input wire stat_cand_ovf;
  input wire stat_list_full_valid;
  input wire [15:0] stat_list_full_count;
  input wire [N_COMB-1:0] stat_fit_drop;
  input wire stat_sat;
  input wire stat_track_ovf;
  input wire stat_trunc;
  input wire stat_evt_drop;
  input wire stat_abort;
  input wire stat_track_sent;
  input wire stat_vtx;

  wire unused_pprot = ^pprot;

  // ADDRESS DECODE
  wire aligned = paddr[1:0] == 2'b00;
  wire in_base = paddr[APB_ADDR_W-1:8] == 7'h00;
  wire in_layer = paddr[APB_ADDR_W-1:8] == A_LAYER[APB_ADDR_W-1:8];
  wire in_inv_dr = paddr[APB_ADDR_W-1:8] == A_INV_DR[APB_ADDR_W-1:8];
  wire in_vtx = paddr[APB_ADDR_W-1:8] == A_VTX_BIN_SHIFT[APB_ADDR_W-1:8];
  wire in_ms = paddr[APB_ADDR_W-1:12] == A_MS[APB_ADDR_W-1:12];
  wire in_geo = paddr[APB_ADDR_W-1] == A_GEO[APB_ADDR_W-1];
  wire [7:0] base_offset = paddr[7:0];

  wire [2:0] layer = paddr[7:5];
  wire [2:0] layer_field = paddr[4:2];
  wire [5:0] pair = paddr[7:2];
  wire [MS_LAYER_BITS-1:0] ms_layer = paddr[11:MS_COL_BITS+3];
  wire [MS_COL_BITS-1:0] ms_col = paddr[MS_COL_BITS+2:3];
  wire [COL_W+3:0] ms_flat = {ms_layer[2:0], ms_col[COL_W-1:0], paddr[2]};
  wire [MS_INDEX_W-1:0] ms_index = ms_flat[MS_INDEX_W-1:0];

  // With fewer than four layers the top layer bits stay outside the index
  generate
    if (MS_INDEX_W < COL_W + 4) begin : g_ms_high
      wire unused_ms_high = ^ms_flat[COL_W+3:MS_INDEX_W];
    end
  endgenerate
  wire [GEO_ADDR_W-1:0] geo_entry = paddr[GEO_ADDR_W+3:4];
  wire [1:0] geo_word = paddr[3:2];

  wire layer_ok = in_layer && layer < LAYER_LIMIT && layer_field <= F_VAR_Z;
  wire inv_dr_ok = in_inv_dr && pair < PAIR_LIMIT;
  wire ms_ok = in_ms && ms_layer < MS_LAYER_LIMIT && {1'b0, ms_col} < MS_COL_LIMIT;
  wire geo_ok = in_geo && {1'b0, geo_entry} < GEO_LIMIT && geo_word != 2'd3;

  // Base registers
  wire base_rw = in_base && (base_offset <= A_KF_KR[7:0] && base_offset != A_ID[7:0] ||
      base_offset == A_BANK_OWNER0[7:0] || base_offset == A_BANK_OWNER1[7:0]);
  wire [5:0] event_cnt_index = base_offset[7:2] - A_EVENT_CNT[7:2];
  wire [5:0] lane_cnt_index = base_offset[7:2] - A_LANE_ERR_CNT[7:2];
  wire event_cnt = in_base && base_offset >= A_EVENT_CNT[7:0] && event_cnt_index < EVENT_CNT_LIMIT;
  wire lane_cnt = in_base && base_offset >= A_LANE_ERR_CNT[7:0] && lane_cnt_index < LANE_CNT_LIMIT;
  wire base_ro = in_base && (base_offset == A_ID[7:0] || base_offset == A_SLOT_STATUS[7:0]) ||
      event_cnt || lane_cnt;

  // Vertex registers, then the weight table from 0x340
  wire vtx_scalar = in_vtx && base_offset <= A_VTX_MIN_SUM[7:0];
  wire vtx_weight = in_vtx && base_offset[7:5] == A_VTX_WEIGHT[7:5];
  wire [2:0] weight_word = paddr[4:2];

  wire mapped = aligned && (base_rw || base_ro || layer_ok || inv_dr_ok || vtx_scalar ||
      vtx_weight || ms_ok || geo_ok);
  wire base_range_bad = in_base && (
      base_offset == A_HT_THRESH[7:0] &&
      (pwdata[2:0] < HT_THRESH_MIN || pwdata[2:0] > HT_THRESH_MAX) ||
      base_offset == A_MIN_LAYERS[7:0] &&
      (pwdata[2:0] < MIN_LAYERS_MIN || pwdata[2:0] > MIN_LAYERS_MAX));
  // The wide build refuses a KF_KR above which the r-phi seed can wrap
`ifdef MTF_WIDE
  wire kf_kr_bad = base_offset == A_KF_KR[7:0] && pwdata[HT_KR_W-1:0] > KF_KR_MAX[HT_KR_W-1:0];
`else
  wire kf_kr_bad = 1'b0;
`endif
  wire [VTX_SHIFT_W-1:0] new_shift = pwdata[VTX_SHIFT_W-1:0];
  wire [VTX_LAYERS_W-1:0] new_layers = pwdata[VTX_LAYERS_W-1:0];
  wire [VTX_SUM_W-1:0] new_sum = pwdata[VTX_SUM_W-1:0];
  wire vtx_range_bad = in_vtx && (
      base_offset == A_VTX_BIN_SHIFT[7:0] &&
      (new_shift < VTX_SHIFT_LOW || new_shift > VTX_SHIFT_HIGH) ||
      base_offset == A_VTX_MIN_LAYERS[7:0] &&
      (new_layers < VTX_LAYERS_LOW || new_layers > VTX_LAYERS_HIGH) ||
      base_offset == A_VTX_MIN_SUM[7:0] &&
      (new_sum == {VTX_SUM_W{1'b0}} || new_sum > VTX_SUM_HIGH));
  wire range_bad = pwrite && (base_range_bad || in_base && kf_kr_bad || vtx_range_bad);
  wire access_error = !mapped || pwrite && (pstrb != 4'hF || base_ro) || range_bad;
  // Reads of the table and commits of an entry wait for the table
  wire geo_table = mapped && geo_ok && (!pwrite || geo_word == 2'd2) && !access_error;

  // STORAGE
  reg [31:0] irq_en_reg;
  reg [31:0] geo_stage_reg[0:1];
  reg [R_W-1:0] r_nom_reg[0:N_LAYER-1];
  reg [BEND_WIN_W-1:0] bend_win_reg[0:N_LAYER-1];
  reg [WIN16_W-1:0] z_win_reg[0:N_LAYER-1];
  reg [VAR_W-1:0] var_phi_reg[0:N_LAYER-1];
  reg [VAR_W-1:0] var_z_reg[0:N_LAYER-1];
  reg [INV_DR_W-1:0] inv_dr_reg[0:N_PAIR-1];
  reg [N_MS*MS_ENTRY_W-1:0] ms_reg;  // flat, every entry drives the engines
  reg [VTX_N_WEIGHT*VTX_WEIGHT_W-1:0] vtx_weight_reg;

  wire [31:0] status;
  wire [N_CNT*CNT_W-1:0] counters;
  wire [31:0] slot_status;

  wire [CNT_W-1:0] counter_word[0:N_CNT-1];

  genvar gc;
  generate
    for (gc = 0; gc < N_CNT; gc = gc + 1) begin : g_counter
      assign counter_word[gc] = counters[gc*CNT_W+:CNT_W];
    end
  endgenerate

  // Bank owners as two register words
  wire [31:0] owner_word[0:1];
  wire [OWNER_W-1:0] owner_merge[0:1];

  genvar gw;
  genvar gb;
  generate
    for (gw = 0; gw < 2; gw = gw + 1) begin : g_owner
      for (gb = 0; gb < 32; gb = gb + 1) begin : g_bit
        if (32 * gw + gb < OWNER_W) begin : g_used
          assign owner_word[gw][gb] = cfg_bank_owner[32*gw+gb];
        end else begin : g_none
          assign owner_word[gw][gb] = 1'b0;
        end
      end
      for (gb = 0; gb < OWNER_W; gb = gb + 1) begin : g_merge
        if (gb >= 32 * gw && gb < 32 * gw + 32) begin : g_new
          assign owner_merge[gw][gb] = pwdata[gb-32*gw];
        end else begin : g_old
          assign owner_merge[gw][gb] = cfg_bank_owner[gb];
        end
      end
    end
  endgenerate

  // READ VALUE
  reg [31:0] read_value;
  reg [31:0] base_value;
  reg [31:0] layer_value;
  reg [31:0] vtx_value;
  integer n;
  integer l;
  integer p;

  always @(*) begin
    base_value = 32'd0;
    case (base_offset)
      A_ID[7:0]: base_value = ID_VALUE;
      A_CTRL[7:0]: base_value = {31'd0, cfg_en};
      A_STATUS[7:0]: base_value = status;
      A_IRQ_EN[7:0]: base_value = irq_en_reg;
      A_HT_THRESH[7:0]: base_value = {29'd0, cfg_ht_thresh};
      A_MIN_LAYERS[7:0]: base_value = {29'd0, cfg_min_layers};
      A_CHI2_CUT[7:0]: base_value = {{(32 - CHI2_CUT_W) {1'b0}}, cfg_chi2_cut};
      A_Z0_WIN[7:0]: base_value = {16'd0, cfg_z0_win};
      A_COT_WIN[7:0]: base_value = {16'd0, cfg_cot_win};
      A_COLLECT_MARGIN[7:0]: base_value = {16'd0, cfg_collect_margin};
      A_HT_KR[7:0]: base_value = {{(32 - HT_KR_W) {1'b0}}, cfg_ht_kr};
      A_KF_KR[7:0]: base_value = {{(32 - HT_KR_W) {1'b0}}, cfg_kf_kr};
      A_SLOT_STATUS[7:0]: base_value = slot_status;
      default: begin
        if (event_cnt) begin
          base_value = counter_word[event_cnt_index[CNT_INDEX_W-1:0]];
        end
        if (lane_cnt) begin
          base_value = counter_word[lane_cnt_index[CNT_INDEX_W-1:0]+LANE_CNT_BASE];
        end
      end
    endcase
    if (base_offset == A_BANK_OWNER0[7:0]) begin
      base_value = owner_word[0];
    end
    if (base_offset == A_BANK_OWNER1[7:0]) begin
      base_value = owner_word[1];
    end
  end

  always @(*) begin
    layer_value = 32'd0;
    for (n = 0; n < N_LAYER; n = n + 1) begin
      if (layer == n[2:0]) begin
        case (layer_field)
          F_R_NOM: layer_value = {{(32 - R_W) {1'b0}}, r_nom_reg[n]};
          F_BEND_WIN: layer_value = {{(32 - BEND_WIN_W) {1'b0}}, bend_win_reg[n]};
          F_Z_WIN: layer_value = {16'd0, z_win_reg[n]};
          F_VAR_PHI: layer_value = {{(32 - VAR_W) {1'b0}}, var_phi_reg[n]};
          F_VAR_Z: layer_value = {{(32 - VAR_W) {1'b0}}, var_z_reg[n]};
          default: layer_value = 32'd0;
        endcase
      end
    end
  end

  always @(*) begin
    case (base_offset)
      A_VTX_BIN_SHIFT[7:0]: vtx_value = {{(32 - VTX_SHIFT_W) {1'b0}}, cfg_vtx_bin_shift};
      A_VTX_MIN_LAYERS[7:0]: vtx_value = {{(32 - VTX_LAYERS_W) {1'b0}}, cfg_vtx_min_layers};
      A_VTX_WIN[7:0]: vtx_value = {{(32 - VTX_WIN_W) {1'b0}}, cfg_vtx_win};
      A_VTX_MIN_SUM[7:0]: vtx_value = {{(32 - VTX_SUM_W) {1'b0}}, cfg_vtx_min_sum};
      default: vtx_value = vtx_weight ? vtx_weight_reg[weight_word*32+:32] : 32'd0;
    endcase
  end

  always @(*) begin
    if (in_base) begin
      read_value = base_value;
    end else if (in_layer) begin
      read_value = layer_value;
    end else if (inv_dr_ok) begin
      read_value = {{(32 - INV_DR_W) {1'b0}}, inv_dr_reg[pair[PAIR_W-1:0]]};
    end else if (in_vtx) begin
      read_value = vtx_value;
    end else if (ms_ok) begin
      read_value = {{(32 - MS_ENTRY_W) {1'b0}}, ms_reg[ms_index*MS_ENTRY_W+:MS_ENTRY_W]};
      if (paddr[2]) begin
        read_value = read_value & ~MS_RZ_CLEAR;
      end
    end else begin
      read_value = 32'd0;
    end
  end

  // APB TRANSFER
  // Read data and the error are captured in the setup phase, and in every
  // reset cycle so that an access phase in the first cycle out of reset
  // completes with them. Without psel a reset cycle clears the error and the
  // table flag, so both are known out of reset.
  reg table_reg;
  reg [1:0] geo_state_reg;

  wire access = psel && penable;
  wire capture = psel && !penable || !presetn;

  assign pready  = presetn && !(access && table_reg && geo_state_reg != GEO_DONE);
  assign geo_req = geo_state_reg == GEO_WAIT;

  wire write_done = access && pready && pwrite && !pslverr;

  always @(posedge clk) begin
    if (capture) begin
      prdata <= pwrite ? 32'd0 : read_value;
      pslverr <= psel && access_error;
      table_reg <= psel && geo_table;
      geo_we <= pwrite;
      geo_addr <= geo_entry;
      geo_wdata <= {pwdata, geo_stage_reg[1], geo_stage_reg[0]};
    end else if (geo_state_reg == GEO_WAIT && geo_ack && !geo_we) begin
      prdata <= geo_rdata[32*geo_word+:32];
    end
  end

  always @(posedge clk) begin
    if (!presetn) begin
      geo_state_reg <= GEO_IDLE;
    end else begin
      case (geo_state_reg)
        GEO_IDLE: begin
          if (access && table_reg) begin
            geo_state_reg <= GEO_WAIT;
          end
        end
        GEO_WAIT: begin
          if (geo_ack) begin
            geo_state_reg <= GEO_DONE;
          end
        end
        default: begin
          geo_state_reg <= GEO_IDLE;
        end
      endcase
    end
  end

  // REGISTER WRITES
  wire wr_base = write_done && in_base;
  wire [31:0] wdata = pwdata;

  always @(posedge clk) begin
    if (!presetn) begin
      cfg_en <= 1'b0;
      cfg_relock <= 1'b0;
      irq_en_reg <= 32'd0;
      cfg_ht_thresh <= HT_THRESH_RESET;
      cfg_min_layers <= MIN_LAYERS_RESET;
      cfg_chi2_cut <= CHI2_CUT_RESET;
      cfg_z0_win <= Z0_WIN_RESET;
      cfg_cot_win <= COT_WIN_RESET;
      cfg_collect_margin <= {WIN16_W{1'b0}};
      cfg_ht_kr <= {HT_KR_W{1'b0}};
      cfg_kf_kr <= {HT_KR_W{1'b0}};
      cfg_bank_owner <= {OWNER_W{1'b1}};
    end else begin
      cfg_relock <= wr_base && base_offset == A_CTRL[7:0] && wdata[1];
      if (wr_base) begin
        case (base_offset)
          A_CTRL[7:0]: cfg_en <= wdata[0];
          A_IRQ_EN[7:0]: irq_en_reg <= wdata & STATUS_MASK;
          A_HT_THRESH[7:0]: cfg_ht_thresh <= wdata[2:0];
          A_MIN_LAYERS[7:0]: cfg_min_layers <= wdata[2:0];
          A_CHI2_CUT[7:0]: cfg_chi2_cut <= wdata[CHI2_CUT_W-1:0];
          A_Z0_WIN[7:0]: cfg_z0_win <= wdata[WIN16_W-1:0];
          A_COT_WIN[7:0]: cfg_cot_win <= wdata[WIN16_W-1:0];
          A_COLLECT_MARGIN[7:0]: cfg_collect_margin <= wdata[WIN16_W-1:0];
          A_HT_KR[7:0]: cfg_ht_kr <= wdata[HT_KR_W-1:0];
          A_KF_KR[7:0]: cfg_kf_kr <= wdata[HT_KR_W-1:0];
          A_BANK_OWNER0[7:0]: cfg_bank_owner <= owner_merge[0];
          A_BANK_OWNER1[7:0]: cfg_bank_owner <= owner_merge[1];
          default: begin
          end
        endcase
      end
    end
  end

  // Per-layer constants
  always @(posedge clk) begin
    for (l = 0; l < N_LAYER; l = l + 1) begin
      if (!presetn) begin
        r_nom_reg[l] <= {R_W{1'b0}};
        bend_win_reg[l] <= BEND_WIN_RESET;
        z_win_reg[l] <= Z_WIN_RESET;
        var_phi_reg[l] <= {VAR_W{1'b0}};
        var_z_reg[l] <= {VAR_W{1'b0}};
      end else if (write_done && in_layer && layer == l[2:0]) begin
        case (layer_field)
          F_R_NOM: r_nom_reg[l] <= wdata[R_W-1:0];
          F_BEND_WIN: bend_win_reg[l] <= wdata[BEND_WIN_W-1:0];
          F_Z_WIN: z_win_reg[l] <= wdata[WIN16_W-1:0];
          F_VAR_PHI: var_phi_reg[l] <= wdata[VAR_W-1:0];
          F_VAR_Z: var_z_reg[l] <= wdata[VAR_W-1:0];
          default: begin
          end
        endcase
      end
    end
  end

  // Vertex histogram. Only mapped offsets complete a write, so any other
  // offset of the page is a weight word.
  always @(posedge clk) begin
    if (!presetn) begin
      cfg_vtx_bin_shift <= VTX_SHIFT_RESET;
      cfg_vtx_min_layers <= VTX_LAYERS_RESET;
      cfg_vtx_win <= VTX_WIN_RESET;
      cfg_vtx_min_sum <= VTX_MIN_SUM_RESET;
      vtx_weight_reg <= VTX_WEIGHT_RESET;
    end else if (write_done && in_vtx) begin
      case (base_offset)
        A_VTX_BIN_SHIFT[7:0]: cfg_vtx_bin_shift <= wdata[VTX_SHIFT_W-1:0];
        A_VTX_MIN_LAYERS[7:0]: cfg_vtx_min_layers <= wdata[VTX_LAYERS_W-1:0];
        A_VTX_WIN[7:0]: cfg_vtx_win <= wdata[VTX_WIN_W-1:0];
        A_VTX_MIN_SUM[7:0]: cfg_vtx_min_sum <= wdata[VTX_SUM_W-1:0];
        default: vtx_weight_reg[weight_word*32+:32] <= wdata;
      endcase
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < N_PAIR; p = p + 1) begin
      if (!presetn) begin
        inv_dr_reg[p] <= {INV_DR_W{1'b0}};
      end else if (write_done && in_inv_dr && pair == p[5:0]) begin
        inv_dr_reg[p] <= wdata[INV_DR_W-1:0];
      end
    end
  end

  // Tables are never reset
  always @(posedge clk) begin
    if (write_done && ms_ok) begin
      ms_reg[ms_index*MS_ENTRY_W+:MS_ENTRY_W] <= wdata[MS_ENTRY_W-1:0];
    end
    if (write_done && in_geo && geo_word != 2'd2) begin
      geo_stage_reg[geo_word[0]] <= wdata & ~(geo_word[0] ? GEO_STAGE1_RSVD : 32'd0);
    end
  end

  // CONFIGURATION BUSES
  assign cfg_vtx_weight = vtx_weight_reg;
  genvar gl;
  generate
    for (gl = 0; gl < N_MS; gl = gl + 1) begin : g_ms
      if (gl % 2 == 1) begin : g_rz
        assign cfg_ms[gl*MS_ENTRY_W+:MS_ENTRY_W] = ms_reg[gl*MS_ENTRY_W+:MS_ENTRY_W] & MS_RZ_KEEP;
      end else begin : g_rphi
        assign cfg_ms[gl*MS_ENTRY_W+:MS_ENTRY_W] = ms_reg[gl*MS_ENTRY_W+:MS_ENTRY_W];
      end
    end
    for (gl = 0; gl < N_LAYER; gl = gl + 1) begin : g_layer
      assign cfg_r_nom[gl*R_W+:R_W] = r_nom_reg[gl];
      assign cfg_bend_win[gl*BEND_WIN_W+:BEND_WIN_W] = bend_win_reg[gl];
      assign cfg_z_win[gl*WIN16_W+:WIN16_W] = z_win_reg[gl];
      assign cfg_var_phi[gl*VAR_W+:VAR_W] = var_phi_reg[gl];
      assign cfg_var_z[gl*VAR_W+:VAR_W] = var_z_reg[gl];
    end
    for (gl = 0; gl < N_PAIR; gl = gl + 1) begin : g_pair
      assign cfg_inv_dr[gl*INV_DR_W+:INV_DR_W] = inv_dr_reg[gl];
    end
  endgenerate

  // COUNTERS AND STATUS
  wire cnt_clr = wr_base && base_offset == A_CTRL[7:0] && wdata[2];
  wire status_write = wr_base && base_offset == A_STATUS[7:0];
  wire [31:0] status_clear = status_write ? wdata & STATUS_MASK : 32'd0;

  mtf_regs_stat u_stat (
      .clk                 (clk),
      .presetn             (presetn),
      .cnt_clr             (cnt_clr),
      .status_clear        (status_clear),
      .stat_release        (stat_release),
      .stat_late           (stat_late),
      .slot_locked         (slot_locked),
      .close_valid         (close_valid),
      .close_tag           (close_tag),
      .close_status        (close_status),
      .stat_stub_drop      (stat_stub_drop),
      .stat_cand_ovf       (stat_cand_ovf),
      .stat_list_full_valid(stat_list_full_valid),
      .stat_list_full_count(stat_list_full_count),
      .stat_fit_drop       (stat_fit_drop),
      .stat_sat            (stat_sat),
      .stat_track_ovf      (stat_track_ovf),
      .stat_trunc          (stat_trunc),
      .stat_evt_drop       (stat_evt_drop),
      .stat_abort          (stat_abort),
      .stat_track_sent     (stat_track_sent),
      .stat_vtx            (stat_vtx),
      .status              (status),
      .counters            (counters),
      .slot_status         (slot_status)
  );

  always @(posedge clk) begin
    if (!presetn) begin
      irq <= 1'b0;
    end else begin
      irq <= |(status & irq_en_reg);
    end
  end

endmodule
