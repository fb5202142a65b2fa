// Kalman engine: a ring of KF_RING fit slots around one update pipeline.

module mtf_kf_engine (
    clk,
    rst_n,
    ring_slot,
    start,
    start_op0,
    start_row,
    start_meta,
    seed_x,
    neg_yk,
    res_valid,
    res_data,
    res_tag
);

  `include "mtf_defs.vh"

  localparam integer RING_W = $clog2(KF_RING);
  localparam integer ROUND_W = $clog2(N_ROUND);
  localparam integer PRAM_W = 2 * KF_PS_W;
  localparam integer XRAM_W = 2 * KF_XS_W + 1;  // both views and the saturation flag
  localparam integer KR_TOP = HT_KR_W - 1;  // largest LK
  localparam integer NEG_YK_W = KF_RECIP_W + 1 + KR_TOP - $clog2(KF_KR_MIN);
  localparam integer QPT_LSB = KR_TOP + KF_RECIP_W - TRK_QPT_FRAC;  // -yK scaled by 2^(KR_TOP - LK)
  localparam integer LAST_ROUND = N_ROUND - 1;
  localparam integer META_LEAD = KF_UPD_LAT - 1;  // retire fields read before the last output
  localparam integer X_LEAD = KF_X_LATE - 1;
  localparam [63:0] ONE = 64'd1;

  // PORTS
  // start_op0, start_row and start_meta belong to the start cycle, seed_x
  // to KF_SEED_LAT cycles later.
  input wire clk;
  input wire rst_n;
  input wire [RING_W-1:0] ring_slot;  // slot at the ring input
  input wire start;
  input wire [KF_OP0_W-1:0] start_op0;
  input wire [KF_ROW_W-1:0] start_row;
  input wire [KF_META_W-1:0] start_meta;
  input wire [2*KF_XS_W-1:0] seed_x;
  input wire [NEG_YK_W-1:0] neg_yk;  // -yK 2^(KR_TOP - LK)
  output wire res_valid;
  output wire [RES_W-1:0] res_data;
  output wire [TAG_W-1:0] res_tag;

  genvar l;
  integer k;

  // SLOT STATE
  // A busy slot is in the update pipeline once per lap and advances one
  // round each time.
  reg [KF_RING-1:0] busy_reg;
  reg [ROUND_W-1:0] round_reg[0:KF_RING-1];
  wire [RING_W-1:0] next_slot;
  wire [ROUND_W-1:0] round_now;
  wire active;

  assign next_slot = ring_slot + 1'b1;
  assign round_now = start ? {ROUND_W{1'b0}} : round_reg[ring_slot];
  assign active = start || busy_reg[ring_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {KF_RING{1'b0}};
      for (k = 0; k < KF_RING; k = k + 1) begin
        round_reg[k] <= {ROUND_W{1'b0}};
      end
    end else if (active) begin
      busy_reg[ring_slot]  <= (round_now != LAST_ROUND[ROUND_W-1:0]);
      round_reg[ring_slot] <= round_now + 1'b1;
    end
  end

  // ENTRY SIDEBAND
  // Bit k describes the slot that entered the update k cycles ago.
  reg [KF_UPD_LAT:1] ent_valid;
  reg [KF_UPD_LAT:1] ent_first;
  reg [KF_UPD_LAT:1] ent_last;
  reg [KF_UPD_LAT:1] ent_hit;
  wire op_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      ent_valid <= {KF_UPD_LAT{1'b0}};
      ent_first <= {KF_UPD_LAT{1'b0}};
      ent_last  <= {KF_UPD_LAT{1'b0}};
      ent_hit   <= {KF_UPD_LAT{1'b0}};
    end else begin
      ent_valid <= {ent_valid[KF_UPD_LAT-1:1], active};
      ent_first <= {ent_first[KF_UPD_LAT-1:1], start};
      ent_last  <= {ent_last[KF_UPD_LAT-1:1], active && (round_now == LAST_ROUND[ROUND_W-1:0])};
      ent_hit   <= {ent_hit[KF_UPD_LAT-1:1], active && op_hit};
    end
  end

  // JOB RAMS
  // Operands of layers 1 to N_LAYER-1, read one cycle ahead for the round
  // due; layer 0 comes from the start operands.
  reg  [ ROUND_W-1:0] read_round_reg;
  wire [KF_ROW_W-1:0] row_rdata;

  always @(posedge clk) begin
    read_round_reg <= round_reg[next_slot];
  end

  generate
    for (l = 1; l < N_LAYER; l = l + 1) begin : g_layer_ram
      localparam integer ROUND = l;
      wire read;

      assign read = busy_reg[next_slot] && (round_reg[next_slot] == ROUND[ROUND_W-1:0]);

      mtf_ram_1r1w #(
          .WIDTH(KF_OP_W),
          .DEPTH(KF_RING)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .we   (start),
          .waddr(ring_slot),
          .wdata(start_row[(l-1)*KF_OP_W+:KF_OP_W]),
          .re   (read),
          .raddr(next_slot),
          .rdata(row_rdata[(l-1)*KF_OP_W+:KF_OP_W])
      );
    end
  endgenerate

  // the retire fields are read for the format stages after the last round
  wire [KF_META_W-1:0] meta_rdata;
  wire [RING_W-1:0] meta_raddr;

  assign meta_raddr = ring_slot - META_LEAD[RING_W-1:0];

  mtf_ram_1r1w #(
      .WIDTH(KF_META_W),
      .DEPTH(KF_RING)
  ) u_meta_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (start),
      .waddr(ring_slot),
      .wdata(start_meta),
      .re   (ent_valid[KF_UPD_LAT-1] && ent_last[KF_UPD_LAT-1]),
      .raddr(meta_raddr),
      .rdata(meta_rdata)
  );

  // STATE RAMS
  // The covariance part is read for the update input, the x part
  // KF_X_LATE cycles later. Both are written from the update output, and a
  // slot whose round has no stub keeps its state.
  localparam [KF_P_W-1:0] P0 = 1 << KF_P0_LOG2;
  localparam [KF_FMANT_W-1:0] D0_F = 1 << (KF_FMANT_W - 1);
  localparam [KF_EXP_W-1:0] D0_E = KF_D0_EXP[KF_EXP_W-1:0];
  localparam [KF_PS_W-1:0] P_SEED = {D0_E, D0_F, P0, {KF_P_W{1'b0}}, P0};

  wire [PRAM_W-1:0] p_rdata;
  wire [XRAM_W-1:0] x_rdata;
  wire [RING_W-1:0] x_raddr;
  wire [RING_W-1:0] wb_addr;
  wire upd_valid;
  wire upd_hit;
  wire out_valid;
  wire out_hit;
  wire [PRAM_W-1:0] upd_p;
  wire [2*KF_XS_W-1:0] upd_x;
  wire upd_sat;
  wire wb_en;

  assign x_raddr = ring_slot - X_LEAD[RING_W-1:0];
  assign wb_addr = ring_slot - KF_UPD_LAT[RING_W-1:0];
  assign wb_en = upd_valid && (upd_hit || ent_first[KF_UPD_LAT]);

  // Retire and write-back follow the ring schedule, never the update's own
  // valid and hit, so control holds when the arithmetic is cut for a proof.
  assign upd_valid = ent_valid[KF_UPD_LAT];
  assign upd_hit = ent_hit[KF_UPD_LAT];

  mtf_ram_1r1w #(
      .WIDTH(PRAM_W),
      .DEPTH(KF_RING)
  ) u_p_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wb_en),
      .waddr(wb_addr),
      .wdata(upd_hit ? upd_p : {P_SEED, P_SEED}),
      .re   (busy_reg[next_slot]),
      .raddr(next_slot),
      .rdata(p_rdata)
  );

  mtf_ram_1r1w #(
      .WIDTH(XRAM_W),
      .DEPTH(KF_RING)
  ) u_x_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wb_en),
      .waddr(wb_addr),
      .wdata({upd_sat, upd_x}),
      .re   (ent_valid[KF_X_LATE-1] && !ent_first[KF_X_LATE-1]),
      .raddr(x_raddr),
      .rdata(x_rdata)
  );

  // UPDATE INPUT
  // Rounds past the last layer, which only the small configuration has, get
  // an operand without a hit, so the state passes through unchanged.
  reg [KF_OP_W-1:0] op;

  generate
    if (N_LAYER > 1) begin : g_op_mux
      integer r;
      always @* begin
        op = {{R_W{1'b0}}, start_op0};
        for (r = 1; r < N_LAYER; r = r + 1) begin
          if (!start && (read_round_reg == r[ROUND_W-1:0])) begin
            op = row_rdata[(r-1)*KF_OP_W+:KF_OP_W];
          end
        end
        if (!start && (read_round_reg >= N_LAYER[ROUND_W-1:0])) begin
          op = {KF_OP_W{1'b0}};
        end
      end
    end else begin : g_op_first
      always @* begin
        op = {{R_W{1'b0}}, start_op0};
      end
      wire unused_row;
      assign row_rdata  = {KF_ROW_W{1'b0}};
      assign unused_row = ^{row_rdata, read_round_reg, start_row};
    end
  endgenerate

  assign op_hit = op[KF_OP0_W-1];

  mtf_kf_update u_update (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (active),
      .in_hit   (op_hit),
      .in_a     (op[KF_OP_W-1:KF_OP0_W]),
      .in_vr    (op[PHI_W+Z_W+:2*KF_VR_W]),
      .in_phi   (op[Z_W+:PHI_W]),
      .in_z     (op[Z_W-1:0]),
      .in_p     (start ? {P_SEED, P_SEED} : p_rdata),
      .in_x     (ent_first[KF_X_LATE] ? seed_x : x_rdata[2*KF_XS_W-1:0]),
      .in_sat   (!ent_first[KF_X_LATE] && x_rdata[2*KF_XS_W]),
      .out_valid(out_valid),
      .out_hit  (out_hit),
      .out_p    (upd_p),
      .out_x    (upd_x),
      .out_sat  (upd_sat)
  );

  // FORMAT STAGE 1
  // After the last round: r_ref x1 and x1 (-yK) partial products, COT and
  // chi-square fields.
  localparam integer SPLIT = 17;
  localparam integer XHI_W = KF_X_W - SPLIT;
  localparam integer YHI_W = NEG_YK_W - SPLIT;
  localparam integer LO_W = R_W + SPLIT;
  localparam integer HI_W = R_W + XHI_W + 1;
  localparam integer QLL_W = 2 * SPLIT;
  localparam integer QLH_W = SPLIT + 1 + YHI_W;
  localparam integer QHL_W = XHI_W + SPLIT + 1;
  localparam integer QHH_W = XHI_W + YHI_W;
  localparam integer COT_SUM_W = KF_X_W - KF_COT_FRAC + 1;
  localparam integer CHI2_ROUND = KF_CHI2_FRAC - 3;  // LSB 1/8 from 2^-8
  localparam integer PHI_SUM_W = KF_X_W + KF_A_SHIFT + 3;
  localparam integer QPT_SUM_W = KF_X_W + NEG_YK_W + 1;

  wire signed [KF_X_W-1:0] x1_rphi;
  wire signed [KF_X_W-1:0] x2_rphi;
  wire signed [KF_X_W-1:0] x1_rz;
  wire signed [KF_X_W-1:0] x2_rz;
  wire [KF_CHI2_W-1:0] chi2_rphi;
  wire [KF_CHI2_W-1:0] chi2_rz;
  wire [R_W-1:0] r_ref;
  wire [SPLIT-1:0] neg_yk_lo;
  wire signed [YHI_W-1:0] neg_yk_hi;
  localparam [63:0] COT_HALF = ONE << (KF_COT_FRAC - 1);
  localparam [63:0] CHI2_HALF = ONE << (CHI2_ROUND - 1);
  wire signed [KF_X_W:0] cot_round;
  wire signed [COT_SUM_W-1:0] cot_sum;
  wire [KF_CHI2_W:0] chi2_rphi_round;
  wire [KF_CHI2_W:0] chi2_rz_round;
  wire [KF_CHI2_W-CHI2_ROUND:0] chi2_rphi_sum;
  wire [KF_CHI2_W-CHI2_ROUND:0] chi2_rz_sum;

  assign x1_rphi = upd_x[KF_XS_X1_LSB+:KF_X_W];
  assign x2_rphi = upd_x[KF_XS_X2_LSB+:KF_X_W];
  assign chi2_rphi = upd_x[KF_XS_CHI2_LSB+:KF_CHI2_W];
  assign x1_rz = upd_x[KF_XS_W+KF_XS_X1_LSB+:KF_X_W];
  assign x2_rz = upd_x[KF_XS_W+KF_XS_X2_LSB+:KF_X_W];
  assign chi2_rz = upd_x[KF_XS_W+KF_XS_CHI2_LSB+:KF_CHI2_W];
  assign r_ref = meta_rdata[R_W-1:0];
  assign neg_yk_lo = neg_yk[SPLIT-1:0];
  assign neg_yk_hi = neg_yk[NEG_YK_W-1:SPLIT];
  assign cot_round = $signed({x1_rz[KF_X_W-1], x1_rz}) + $signed(COT_HALF[KF_X_W:0]);
  assign cot_sum = cot_round[KF_X_W:KF_COT_FRAC];
  assign chi2_rphi_round = {1'b0, chi2_rphi} + CHI2_HALF[KF_CHI2_W:0];
  assign chi2_rz_round = {1'b0, chi2_rz} + CHI2_HALF[KF_CHI2_W:0];
  assign chi2_rphi_sum = chi2_rphi_round[KF_CHI2_W:CHI2_ROUND];
  assign chi2_rz_sum = chi2_rz_round[KF_CHI2_W:CHI2_ROUND];

  reg f1_valid;
  reg [LO_W-1:0] f1_phi_lo;
  reg signed [HI_W-1:0] f1_phi_hi;
  reg [LO_W-1:0] f1_z_lo;
  reg signed [HI_W-1:0] f1_z_hi;
  reg [QLL_W-1:0] f1_qpt_ll;
  reg signed [QLH_W-1:0] f1_qpt_lh;
  reg signed [QHL_W-1:0] f1_qpt_hl;
  reg signed [QHH_W-1:0] f1_qpt_hh;
  reg signed [KF_X_W-1:0] f1_x2_rphi;
  reg signed [KF_X_W-1:0] f1_x2_rz;
  reg signed [COT_SUM_W-1:0] f1_cot;
  reg [CHI2_W-1:0] f1_chi2_rphi;
  reg [CHI2_W-1:0] f1_chi2_rz;
  reg f1_sat;
  reg [KF_META_W-1:0] f1_meta;

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= upd_valid && ent_last[KF_UPD_LAT];
    end
  end

  always @(posedge clk) begin
    f1_phi_lo <= r_ref * x1_rphi[SPLIT-1:0];
    f1_phi_hi <= $signed({1'b0, r_ref}) * $signed(x1_rphi[KF_X_W-1:SPLIT]);
    f1_z_lo <= r_ref * x1_rz[SPLIT-1:0];
    f1_z_hi <= $signed({1'b0, r_ref}) * $signed(x1_rz[KF_X_W-1:SPLIT]);
    f1_qpt_ll <= x1_rphi[SPLIT-1:0] * neg_yk_lo;
    f1_qpt_lh <= $signed({1'b0, x1_rphi[SPLIT-1:0]}) * neg_yk_hi;
    f1_qpt_hl <= $signed(x1_rphi[KF_X_W-1:SPLIT]) * $signed({1'b0, neg_yk_lo});
    f1_qpt_hh <= $signed(x1_rphi[KF_X_W-1:SPLIT]) * neg_yk_hi;
    f1_x2_rphi <= x2_rphi;
    f1_x2_rz <= x2_rz;
    f1_cot <= cot_sum;
    f1_chi2_rphi <= (chi2_rphi_sum >> CHI2_W != 0) ? {CHI2_W{1'b1}} : chi2_rphi_sum[CHI2_W-1:0];
    f1_chi2_rz <= (chi2_rz_sum >> CHI2_W != 0) ? {CHI2_W{1'b1}} : chi2_rz_sum[CHI2_W-1:0];
    f1_sat <= upd_sat;
    f1_meta <= meta_rdata;
  end

  // FORMAT STAGE 2
  // PHI0 = round(x2 - round(r_ref x1, 16), 4) folds into one sum,
  // (x2 2^16 - r_ref x1 + 2^15 - 1 + 2^19) >>> 20.
  localparam integer FOLD = KF_A_SHIFT + KF_X_FRAC;
  localparam [63:0] PHI_BIAS = (ONE << (KF_A_SHIFT - 1)) - ONE + (ONE << (FOLD - 1));
  localparam [63:0] QPT_BIAS = ONE << (QPT_LSB - 1);
  localparam integer F_W = PHI_SUM_W - FOLD;
  localparam integer QPT_FULL_W = QPT_SUM_W - QPT_LSB;

  wire signed [PHI_SUM_W-1:0] phi_sum;
  wire signed [PHI_SUM_W-1:0] z_sum;
  wire signed [QPT_SUM_W-1:0] qpt_sum;

  assign phi_sum = $signed(
      {{3{f1_x2_rphi[KF_X_W-1]}}, f1_x2_rphi, {KF_A_SHIFT{1'b0}}}
  ) - $signed(
      {{(PHI_SUM_W - HI_W - SPLIT) {f1_phi_hi[HI_W-1]}}, f1_phi_hi, {SPLIT{1'b0}}}
  ) - $signed(
      {{(PHI_SUM_W - LO_W) {1'b0}}, f1_phi_lo}
  ) + $signed(
      PHI_BIAS[PHI_SUM_W-1:0]
  );
  assign z_sum = $signed(
      {{3{f1_x2_rz[KF_X_W-1]}}, f1_x2_rz, {KF_A_SHIFT{1'b0}}}
  ) - $signed(
      {{(PHI_SUM_W - HI_W - SPLIT) {f1_z_hi[HI_W-1]}}, f1_z_hi, {SPLIT{1'b0}}}
  ) - $signed(
      {{(PHI_SUM_W - LO_W) {1'b0}}, f1_z_lo}
  ) + $signed(
      PHI_BIAS[PHI_SUM_W-1:0]
  );
  assign qpt_sum = $signed(
      {{(QPT_SUM_W - QLL_W) {1'b0}}, f1_qpt_ll}
  ) + $signed(
      {{(QPT_SUM_W - QLH_W - SPLIT) {f1_qpt_lh[QLH_W-1]}}, f1_qpt_lh, {SPLIT{1'b0}}}
  ) + $signed(
      {{(QPT_SUM_W - QHL_W - SPLIT) {f1_qpt_hl[QHL_W-1]}}, f1_qpt_hl, {SPLIT{1'b0}}}
  ) + $signed(
      {{(QPT_SUM_W - QHH_W - 2 * SPLIT) {f1_qpt_hh[QHH_W-1]}}, f1_qpt_hh, {(2 * SPLIT) {1'b0}}}
  ) + $signed(
      QPT_BIAS[QPT_SUM_W-1:0]
  );

  // A sum fits its field when every bit above the field equals the field's
  // sign bit. Only these bits are tested after the add, so no magnitude
  // compare is stacked on it.
  wire [QPT_FULL_W-1:0] qpt_full;
  wire [F_W-1:0] phi0_full;
  wire [F_W-1:0] z0_full;
  wire qpt_fits;
  wire phi0_fits;
  wire cot_fits;
  wire z0_fits;
  wire [TRK_QPT_W-1:0] qpt_field;
  wire [TRK_PHI0_W-1:0] phi0_field;
  wire [TRK_COT_W-1:0] cot_field;
  wire [TRK_Z0_W-1:0] z0_field;

  assign qpt_full = qpt_sum[QPT_SUM_W-1:QPT_LSB];
  assign phi0_full = phi_sum[PHI_SUM_W-1:FOLD];
  assign z0_full = z_sum[PHI_SUM_W-1:FOLD];

  assign qpt_fits = &qpt_full[QPT_FULL_W-1:TRK_QPT_W-1] || !(|qpt_full[QPT_FULL_W-1:TRK_QPT_W-1]);
  assign phi0_fits = &phi0_full[F_W-1:TRK_PHI0_W-1] || !(|phi0_full[F_W-1:TRK_PHI0_W-1]);
  assign cot_fits = &f1_cot[COT_SUM_W-1:TRK_COT_W-1] || !(|f1_cot[COT_SUM_W-1:TRK_COT_W-1]);
  assign z0_fits = &z0_full[F_W-1:TRK_Z0_W-1] || !(|z0_full[F_W-1:TRK_Z0_W-1]);

  // clamp to the end of the range on the sum's side
  assign qpt_field = qpt_fits ? qpt_full[TRK_QPT_W-1:0] :
      {qpt_full[QPT_FULL_W-1], {(TRK_QPT_W - 1) {!qpt_full[QPT_FULL_W-1]}}};
  assign phi0_field = phi0_fits ? phi0_full[TRK_PHI0_W-1:0] :
      {phi0_full[F_W-1], {(TRK_PHI0_W - 1) {!phi0_full[F_W-1]}}};
  assign cot_field = cot_fits ? f1_cot[TRK_COT_W-1:0] :
      {f1_cot[COT_SUM_W-1], {(TRK_COT_W - 1) {!f1_cot[COT_SUM_W-1]}}};
  assign z0_field = z0_fits ? z0_full[TRK_Z0_W-1:0] :
      {z0_full[F_W-1], {(TRK_Z0_W - 1) {!z0_full[F_W-1]}}};

  reg f2_valid;
  reg [TRK_QPT_W-1:0] f2_qpt;
  reg [TRK_PHI0_W-1:0] f2_phi0;
  reg [TRK_COT_W-1:0] f2_cot;
  reg [TRK_Z0_W-1:0] f2_z0;
  reg [CHI2_W-1:0] f2_chi2_rphi;
  reg [CHI2_W-1:0] f2_chi2_rz;
  reg f2_sat;
  reg [KF_META_W-1:0] f2_meta;

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid <= 1'b0;
    end else begin
      f2_valid <= f1_valid;
    end
  end

  always @(posedge clk) begin
    f2_qpt <= qpt_field;
    f2_phi0 <= phi0_field;
    f2_cot <= cot_field;
    f2_z0 <= z0_field;
    f2_chi2_rphi <= f1_chi2_rphi;
    f2_chi2_rz <= f1_chi2_rz;
    f2_sat <= f1_sat || !qpt_fits || !phi0_fits || !cot_fits || !z0_fits;
    f2_meta <= f1_meta;
  end

  // TRACK BEAT
  // The result leaves straight from the stage 2 registers, because the unit
  // merges the engines ahead of its own result register.
  // meta is {tag, fit ID, layer mask, stub references, r_ref}
  reg [RES_W-1:0] beat;

  always @* begin
    beat = {RES_W{1'b0}};
    beat[TRK_QPT_LSB+:TRK_QPT_W] = f2_qpt;
    beat[TRK_PHI0_LSB+:TRK_PHI0_W] = f2_phi0;
    beat[TRK_COT_LSB+:TRK_COT_W] = f2_cot;
    beat[TRK_Z0_LSB+:TRK_Z0_W] = f2_z0;
    beat[TRK_CHI2_RPHI_LSB+:CHI2_W] = f2_chi2_rphi;
    beat[TRK_CHI2_RZ_LSB+:CHI2_W] = f2_chi2_rz;
    beat[TRK_MASK_LSB+:N_LAYER] = f2_meta[R_W+N_LAYER*TRK_REF_W+:N_LAYER];
    beat[TRK_REF_LSB+:N_LAYER*TRK_REF_W] = f2_meta[R_W+:N_LAYER*TRK_REF_W];
    beat[TRK_FIT_ID_LSB+:FIT_ID_W] = f2_meta[KF_META_W-TAG_W-1-:FIT_ID_W];
    beat[TRK_SAT_BIT] = f2_sat;
  end

  // r_ref ends at the first format stage, and the update's own valid and hit
  // are only compared with the ring schedule by the engine checker
  wire unused_bits;
  assign unused_bits = ^{out_valid, out_hit, phi_sum[FOLD-1:0], z_sum[FOLD-1:0], f2_meta[R_W-1:0],
                         qpt_sum[QPT_LSB-1:0], cot_round[KF_COT_FRAC-1:0],
                         chi2_rphi_round[CHI2_ROUND-1:0], chi2_rz_round[CHI2_ROUND-1:0]};

  assign res_valid = f2_valid;
  assign res_tag = f2_meta[KF_META_W-1-:TAG_W];
  assign res_data = beat;

endmodule
