// Prepares a starting fit job: per-layer operands, retire fields and the seed state.

module mtf_kf_prep (
    clk,
    load,
    in_job,
    in_tag,
    cfg_var_phi,
    cfg_var_z,
    cfg_ms,
    kf_k,
    op0,
    row,
    meta,
    seed_x
);

  `include "mtf_defs.vh"

  localparam integer SPLIT = 17;  // partial products split at bit 17
  localparam integer KPROD_W = KF_X_W + 1;
  localparam integer XHI_W = KF_X_W - SPLIT;
  localparam integer PART_LO_W = R_W + SPLIT;
  localparam integer PART_HI_W = R_W + XHI_W + 1;
  localparam integer SEED_SUM_W = KF_X_W + R_W + 4;
  localparam integer COL_TOP = N_COL - 1;
  localparam integer BIN_MID = N_BIN / 2;
  localparam [63:0] HALF_A = 64'd1 << (KF_A_SHIFT - 1);

  // PORTS
  // load and in_job belong to the cycle before the start, op0, row and meta
  // to the start cycle, seed_x to KF_SEED_LAT cycles after the start.
  input wire clk;
  input wire load;
  input wire [JOB_W-1:0] in_job;
  input wire [TAG_W-1:0] in_tag;
  input wire [N_LAYER*VAR_W-1:0] cfg_var_phi;
  input wire [N_LAYER*VAR_W-1:0] cfg_var_z;
  input wire [N_MS*MS_ENTRY_W-1:0] cfg_ms;
  input wire [HT_KR_W-1:0] kf_k;  // max(KF_KR, KF_KR_MIN)
  output wire [KF_OP0_W-1:0] op0;
  output wire [KF_ROW_W-1:0] row;
  output wire [KF_META_W-1:0] meta;
  output wire [2*KF_XS_W-1:0] seed_x;

  genvar l;
  integer i;

  // VARIANCES OF THE JOB'S COLUMN
  // Vr = max(VAR + MS[l][c][v], 1), looked up while the job is chosen
  wire [COL_W-1:0] in_col;
  wire [2*N_LAYER*KF_VR_W-1:0] in_vr;

  assign in_col = in_job[JB_COL_LSB+:COL_W];

  generate
    for (l = 0; l < N_LAYER; l = l + 1) begin : g_vr
      wire [31:0] index;
      wire [MS_ENTRY_W-1:0] ms_phi;
      wire [MS_ENTRY_W-1:0] ms_z;
      wire [KF_VR_W-1:0] sum_phi;
      wire [KF_VR_W-1:0] sum_z;

      // entry (l, c, v) of the table sits at index (l * N_COL + c) * 2 + v
      assign index  = (l * N_COL + {{(32 - COL_W) {1'b0}}, in_col}) * 2;
      assign ms_phi = cfg_ms[index*MS_ENTRY_W+:MS_ENTRY_W];
      assign ms_z   = cfg_ms[(index+1)*MS_ENTRY_W+:MS_ENTRY_W];
      if (MS_ENTRY_W == VAR_W) begin : g_narrow
        assign sum_phi = {1'b0, cfg_var_phi[l*VAR_W+:VAR_W]} + {1'b0, ms_phi};
        assign sum_z   = {1'b0, cfg_var_z[l*VAR_W+:VAR_W]} + {1'b0, ms_z};
      end else begin : g_wide
        // The r-phi sum saturates at 2^KF_VR_W - 1 so that f(P) Vr stays one
        // multiply. The r-z entry uses only its low VAR_W bits.
        wire [MS_ENTRY_W:0] full_phi;
        wire [VAR_W:0] full_z;
        wire unused_ms_z;

        assign full_phi = {{(MS_ENTRY_W - VAR_W + 1) {1'b0}}, cfg_var_phi[l*VAR_W+:VAR_W]} +
            {1'b0, ms_phi};
        assign sum_phi = (|full_phi[MS_ENTRY_W:KF_VR_W]) ? {KF_VR_W{1'b1}} : full_phi[KF_VR_W-1:0];
        assign full_z = {1'b0, cfg_var_z[l*VAR_W+:VAR_W]} + {1'b0, ms_z[VAR_W-1:0]};
        assign sum_z = {{(KF_VR_W - VAR_W - 1) {1'b0}}, full_z};
        assign unused_ms_z = ^ms_z[MS_ENTRY_W-1:VAR_W];
      end
      assign in_vr[(2*l)*KF_VR_W+:KF_VR_W]   = (sum_phi == 0) ? 1 : sum_phi;
      assign in_vr[(2*l+1)*KF_VR_W+:KF_VR_W] = (sum_z == 0) ? 1 : sum_z;
    end
  endgenerate

  // START REGISTER
  reg [JOB_W-1:0] job_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [2*N_LAYER*KF_VR_W-1:0] vr_reg;

  always @(posedge clk) begin
    if (load) begin
      job_reg <= in_job;
      tag_reg <= in_tag;
      vr_reg  <= in_vr;
    end
  end

  // JOB FIELDS
  wire [N_LAYER-1:0] mask;
  wire [COL_W-1:0] col;
  wire [BIN_W-1:0] bin;
  wire signed [COT_W-1:0] cot;
  wire signed [Z_W-1:0] z0;
  wire [FIT_ID_W-1:0] fit_id;
  wire [N_LAYER*PHI_W-1:0] stub_phi;
  wire [N_LAYER*R_W-1:0] stub_r;
  wire [N_LAYER*Z_W-1:0] stub_z;
  wire [N_LAYER*TRK_REF_W-1:0] refs;

  assign mask = job_reg[JB_MASK_LSB+:N_LAYER];
  assign col = job_reg[JB_COL_LSB+:COL_W];
  assign bin = job_reg[JB_BIN_LSB+:BIN_W];
  assign cot = job_reg[JB_COT_LSB+:COT_W];
  assign z0 = job_reg[JB_Z0_LSB+:Z_W];
  assign fit_id = job_reg[JB_FIT_ID_LSB+:FIT_ID_W];

  generate
    for (l = 0; l < N_LAYER; l = l + 1) begin : g_stub
      localparam integer BASE = JB_STUB_LSB + l * LSTUB_W;
      wire [LREF_W-1:0] list_ref;

      assign stub_phi[l*PHI_W+:PHI_W] = job_reg[BASE+LS_PHI_LSB+:PHI_W];
      assign stub_r[l*R_W+:R_W] = job_reg[BASE+LS_R_LSB+:R_W];
      assign stub_z[l*Z_W+:Z_W] = job_reg[BASE+LS_Z_LSB+:Z_W];
      assign list_ref = mask[l] ? job_reg[BASE+LS_REF_LSB+:LREF_W] : {LREF_W{1'b0}};

      // STUB_REF is {lane - 2l, slot[4:0]} whatever the slot width
      if (LREF_W == TRK_REF_W) begin : g_ref_full
        assign refs[l*TRK_REF_W+:TRK_REF_W] = list_ref;
      end else begin : g_ref_short
        assign refs[l*TRK_REF_W+:TRK_REF_W] = {
          list_ref[LREF_W-1], {(TRK_REF_W - LREF_W) {1'b0}}, list_ref[LREF_W-2:0]
        };
      end
    end
  endgenerate

  // REFERENCE RADIUS
  // The innermost stub sets r_ref, so the first update always has a = 0.
  reg [R_W-1:0] r_ref;

  always @* begin
    r_ref = {R_W{1'b0}};
    for (i = N_LAYER - 1; i >= 0; i = i - 1) begin
      if (mask[i]) begin
        r_ref = stub_r[i*R_W+:R_W];
      end
    end
  end

  // OPERANDS AND RETIRE FIELDS
  assign op0 = {
    mask[0], vr_reg[KF_VR_W+:KF_VR_W], vr_reg[0+:KF_VR_W], stub_phi[0+:PHI_W], stub_z[0+:Z_W]
  };

  generate
    if (N_LAYER == 1) begin : g_no_row
      assign row = 1'b0;
    end
    for (l = 1; l < N_LAYER; l = l + 1) begin : g_row
      wire [  R_W:0] diff;
      wire [R_W-1:0] a;

      assign diff = {1'b0, stub_r[l*R_W+:R_W]} - {1'b0, r_ref};
      assign a = diff[R_W] ? {R_W{1'b0}} : diff[R_W-1:0];
      assign row[(l-1)*KF_OP_W+:KF_OP_W] = {
        a,
        mask[l],
        vr_reg[(2*l+1)*KF_VR_W+:KF_VR_W],
        vr_reg[(2*l)*KF_VR_W+:KF_VR_W],
        stub_phi[l*PHI_W+:PHI_W],
        stub_z[l*Z_W+:Z_W]
      };
    end
  endgenerate

  assign meta = {tag_reg, fit_id, mask, refs, r_ref};

  // SEED STAGE 1: r_ref, (31 - 2 c) K
  wire signed [COL_W+1:0] col_term;
  wire signed [31:0] kprod;
  reg signed [KPROD_W-1:0] s1_kprod;
  reg [R_W-1:0] s1_r_ref;
  reg signed [COT_W-1:0] s1_cot;
  reg signed [Z_W-1:0] s1_z0;
  reg [BIN_W-1:0] s1_bin;

  assign col_term = $signed(COL_TOP[COL_W+1:0]) - $signed({1'b0, col, 1'b0});
  assign kprod = $signed(
      {{(32 - COL_W - 2) {col_term[COL_W+1]}}, col_term}
  ) * $signed(
      {{(32 - HT_KR_W) {1'b0}}, kf_k}
  );

  always @(posedge clk) begin
    s1_kprod <= kprod[KPROD_W-1:0];
    s1_r_ref <= r_ref;
    s1_cot   <= cot;
    s1_z0    <= z0;
    s1_bin   <= bin;
  end

  // SEED STAGE 2: r-phi x1 = round((31 - 2 c) K, 1), r-z partial products
  wire signed [KF_X_W-1:0] x1_rz;
  wire signed [KPROD_W:0] kprod_round;
  reg signed [KF_X_W-1:0] s2_x1_rphi;
  reg signed [KF_X_W-1:0] s2_x1_rz;
  reg [PART_LO_W-1:0] s2_rz_lo;
  reg signed [PART_HI_W-1:0] s2_rz_hi;
  reg [R_W-1:0] s2_r_ref;
  reg signed [Z_W-1:0] s2_z0;
  reg [BIN_W-1:0] s2_bin;

  assign x1_rz = {{(KF_X_W - COT_W - KF_COT_FRAC) {s1_cot[COT_W-1]}}, s1_cot, {KF_COT_FRAC{1'b0}}};
  assign kprod_round = ($signed({s1_kprod[KPROD_W-1], s1_kprod}) + 1) >>> 1;

  always @(posedge clk) begin
    s2_x1_rphi <= kprod_round[KF_X_W-1:0];
    s2_x1_rz <= x1_rz;
    s2_rz_lo <= s1_r_ref * x1_rz[SPLIT-1:0];
    s2_rz_hi <= $signed({1'b0, s1_r_ref}) * $signed(x1_rz[KF_X_W-1:SPLIT]);
    s2_r_ref <= s1_r_ref;
    s2_z0 <= s1_z0;
    s2_bin <= s1_bin;
  end

  // SEED STAGE 3: r-phi partial products, r-z x2 = 16 Z0 + round(r_ref x1, 16)
  wire signed [SEED_SUM_W-1:0] rz_sum;
  reg signed [KF_X_W-1:0] s3_x1_rphi;
  reg signed [KF_X_W-1:0] s3_x1_rz;
  reg signed [KF_X_W-1:0] s3_x2_rz;
  reg [PART_LO_W-1:0] s3_rphi_lo;
  reg signed [PART_HI_W-1:0] s3_rphi_hi;
  reg [BIN_W-1:0] s3_bin;

  assign rz_sum = $signed(
      {{(SEED_SUM_W - PART_HI_W - SPLIT) {s2_rz_hi[PART_HI_W-1]}}, s2_rz_hi, {SPLIT{1'b0}}}
  ) + $signed(
      {{(SEED_SUM_W - PART_LO_W) {1'b0}}, s2_rz_lo}
  ) + $signed(
      {{(SEED_SUM_W - Z_W - KF_X_FRAC - KF_A_SHIFT) {s2_z0[Z_W-1]}}, s2_z0,
               {(KF_X_FRAC + KF_A_SHIFT) {1'b0}}}
  ) + $signed(
      HALF_A[SEED_SUM_W-1:0]
  );

  always @(posedge clk) begin
    s3_x1_rphi <= s2_x1_rphi;
    s3_x1_rz <= s2_x1_rz;
    s3_x2_rz <= rz_sum[KF_A_SHIFT+:KF_X_W];
    s3_rphi_lo <= s2_r_ref * s2_x1_rphi[SPLIT-1:0];
    s3_rphi_hi <= $signed({1'b0, s2_r_ref}) * $signed(s2_x1_rphi[KF_X_W-1:SPLIT]);
    s3_bin <= s2_bin;
  end

  // SEED STAGE 4: r-phi x2 = 65536 (b - 32) + 32768 + round(r_ref x1, 16)
  wire signed [SEED_SUM_W-1:0] rphi_sum;
  localparam integer BIN_FIELD = PHI_BIN_SHIFT + KF_X_FRAC + KF_A_SHIFT;
  wire signed [BIN_W:0] bin_offset;
  reg signed [KF_X_W-1:0] s4_x1_rphi;
  reg signed [KF_X_W-1:0] s4_x1_rz;
  reg signed [KF_X_W-1:0] s4_x2_rz;
  reg signed [KF_X_W-1:0] s4_x2_rphi;

  assign bin_offset = $signed({1'b0, s3_bin}) - $signed(BIN_MID[BIN_W:0]);
  // 65536 (b - 32) + 32768 is placed above the rounding point as a bit pattern
  assign rphi_sum = $signed(
      {{(SEED_SUM_W - PART_HI_W - SPLIT) {s3_rphi_hi[PART_HI_W-1]}}, s3_rphi_hi, {SPLIT{1'b0}}}
  ) + $signed(
      {{(SEED_SUM_W - PART_LO_W) {1'b0}}, s3_rphi_lo}
  ) + $signed(
      {{(SEED_SUM_W - BIN_W - 1 - BIN_FIELD) {bin_offset[BIN_W]}}, bin_offset, 1'b1,
               {(BIN_FIELD - 1) {1'b0}}}
  ) + $signed(
      HALF_A[SEED_SUM_W-1:0]
  );

  always @(posedge clk) begin
    s4_x1_rphi <= s3_x1_rphi;
    s4_x1_rz   <= s3_x1_rz;
    s4_x2_rz   <= s3_x2_rz;
    s4_x2_rphi <= rphi_sum[KF_A_SHIFT+:KF_X_W];
  end

  wire unused_bits;
  assign unused_bits = ^{
    kprod[31:KPROD_W],
    kprod_round[KPROD_W:KF_X_W],
    rz_sum[SEED_SUM_W-1:KF_A_SHIFT+KF_X_W],
    rz_sum[KF_A_SHIFT-1:0],
    rphi_sum[SEED_SUM_W-1:KF_A_SHIFT+KF_X_W],
    rphi_sum[KF_A_SHIFT-1:0]
  };

  assign seed_x = {
    {KF_CHI2_W{1'b0}}, s4_x2_rz, s4_x1_rz, {KF_CHI2_W{1'b0}}, s4_x2_rphi, s4_x1_rphi
  };

endmodule
