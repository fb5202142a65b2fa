// R-z filter: seeds every candidate from its two innermost layers and issues its best two fit jobs.

module mtf_rz_filter (
    clk,
    rst_n,
    s_cl_valid,
    s_cl_tag,
    s_cl_rank,
    s_cl_col,
    s_cl_bin,
    s_cl_count,
    s_cl_nstub,
    s_cl_list,
    s_cev_valid,
    s_cev_tag,
    s_cev_flags,
    cfg_r_nom,
    cfg_inv_dr,
    cfg_z_win,
    cfg_z0_win,
    cfg_cot_win,
    cfg_min_layers,
    m_job_valid,
    m_job_data,
    m_job_tag,
    m_jev_valid,
    m_jev_tag,
    m_jev_flags
);

  `include "mtf_defs.vh"

  // seed s pairs inner stub s / N_LIST with second stub s % N_LIST
  localparam integer N_SEED = N_LIST * N_LIST;
  // With two layers one outer slot is kept, and it never holds a stub.
  localparam integer N_OUTER = (N_LAYER > 2) ? N_LAYER - 2 : 1;
  localparam integer OUTER_BASE = 2;  // lowest layer that can join a seed pair
  localparam integer LAYER_COUNT_W = CR_WIN_LSB - CR_COUNT_LSB;
  localparam integer LIST_COUNT_W = NLIST_W / N_LAYER;
  localparam integer DZ_W = Z_W + 1;
  localparam integer DELTA_W = Z_W + 1;
  localparam integer PICK_W = $clog2(N_LIST);
  localparam integer LAYERS_W = (N_LAYER < 4) ? 3 : $clog2(N_LAYER + 1);  // MIN_LAYERS width
  localparam integer RESIDUAL_W = 16;
  localparam integer KEY_W = LAYERS_W + RESIDUAL_W;
  localparam integer RANK_COUNT_W = $clog2(N_SEED);
  localparam integer N_BETTER = N_SEED * (N_SEED - 1) / 2;

  // STAGES
  // A candidate enters in stage 0 and its jobs leave the stage 10 registers,
  // T_JEV + 1 - T_LIST_DONE cycles after it arrived. Stages 0 and 1 find the
  // seed layers and differences, the seeds hold stages 2 to 8, stage 9 orders
  // them and stage 10 builds the jobs.
  localparam integer DELTA_STAGE = 5;
  localparam integer OUTER_STAGE = 7;
  localparam integer LAST_STAGE = 10;
  localparam integer MARKER_DELAY = T_JEV - (T_LIST_DONE - 1);

  // context: tag, rank, column, bin, inner and second layer
  localparam integer CONTEXT_TAG_LSB = 0;
  localparam integer CONTEXT_RANK_LSB = CONTEXT_TAG_LSB + TAG_W;
  localparam integer CONTEXT_COL_LSB = CONTEXT_RANK_LSB + RANK_W;
  localparam integer CONTEXT_BIN_LSB = CONTEXT_COL_LSB + COL_W;
  localparam integer CONTEXT_INNER_LSB = CONTEXT_BIN_LSB + BIN_W;
  localparam integer CONTEXT_SECOND_LSB = CONTEXT_INNER_LSB + N_LAYER;
  localparam integer CONTEXT_W = CONTEXT_SECOND_LSB + N_LAYER;

  // PORTS
  input wire clk;
  input wire rst_n;
  // candidates with lists
  input wire s_cl_valid;
  input wire [TAG_W-1:0] s_cl_tag;
  input wire [RANK_W-1:0] s_cl_rank;
  input wire [COL_W-1:0] s_cl_col;
  input wire [BIN_W-1:0] s_cl_bin;
  input wire [LAYER_COUNT_W-1:0] s_cl_count;
  input wire [NLIST_W-1:0] s_cl_nstub;
  input wire [LIST_W-1:0] s_cl_list;
  input wire s_cev_valid;
  input wire [TAG_W-1:0] s_cev_tag;
  input wire [EVF_W-1:0] s_cev_flags;
  // configuration
  input wire [N_LAYER*R_W-1:0] cfg_r_nom;
  input wire [N_PAIR*INV_DR_W-1:0] cfg_inv_dr;
  input wire [N_LAYER*WIN16_W-1:0] cfg_z_win;
  input wire [WIN16_W-1:0] cfg_z0_win;
  input wire [WIN16_W-1:0] cfg_cot_win;
  input wire [2:0] cfg_min_layers;
  // fit jobs
  output wire [N_COMB-1:0] m_job_valid;
  output wire [N_COMB*JOB_W-1:0] m_job_data;
  output wire [TAG_W-1:0] m_job_tag;
  output wire m_jev_valid;
  output wire [TAG_W-1:0] m_jev_tag;
  output wire [EVF_W-1:0] m_jev_flags;

  // The Hough layer count plays no part in the r-z filter, and layers below
  // OUTER_BASE always seed, so their Z_WIN is never used.
  wire unused_inputs = ^{s_cl_count, cfg_z_win[OUTER_BASE*WIN16_W-1:0]};

  // STAGE 0: SEED LAYERS
  wire [N_LAYER-1:0] layer_filled;
  wire [N_LAYER-1:0] inner_sel;
  wire [N_LAYER-1:0] rest_sel;
  wire [N_LAYER-1:0] second_sel;
  wire [N_LAYER-1:0] outer_sel;
  wire [N_LAYER*LIST_COUNT_W-1:0] layer_count;

  genvar layer;
  genvar entry;
  generate
    for (layer = 0; layer < N_LAYER; layer = layer + 1) begin : g_layer
      assign layer_count[layer*LIST_COUNT_W+:LIST_COUNT_W] =
          s_cl_nstub[layer*LIST_COUNT_W+:LIST_COUNT_W];
      assign layer_filled[layer] = |s_cl_nstub[layer*LIST_COUNT_W+:LIST_COUNT_W];
    end
  endgenerate

  assign inner_sel  = layer_filled & (~layer_filled + 1'b1);
  assign rest_sel   = layer_filled & ~inner_sel;
  assign second_sel = rest_sel & (~rest_sel + 1'b1);
  assign outer_sel  = rest_sel & ~second_sel;

  generate
    if (N_LAYER <= OUTER_BASE) begin : g_no_outer
      wire unused_outer_sel = ^outer_sel;
    end
  endgenerate

  reg [LIST_COUNT_W-1:0] inner_count;
  reg [LIST_COUNT_W-1:0] second_count;
  integer count_layer;

  always @(*) begin
    inner_count  = {LIST_COUNT_W{1'b0}};
    second_count = {LIST_COUNT_W{1'b0}};
    for (count_layer = 0; count_layer < N_LAYER; count_layer = count_layer + 1) begin
      inner_count = inner_count | ({LIST_COUNT_W{inner_sel[count_layer]}} &
          layer_count[count_layer*LIST_COUNT_W+:LIST_COUNT_W]);
      second_count = second_count | ({LIST_COUNT_W{second_sel[count_layer]}} &
          layer_count[count_layer*LIST_COUNT_W+:LIST_COUNT_W]);
    end
  end

  // seeds and outer stubs in use
  wire [N_SEED-1:0] seed_valid_next;
  wire [N_OUTER*N_LIST-1:0] outer_valid_next;

  genvar seed;
  generate
    for (seed = 0; seed < N_SEED; seed = seed + 1) begin : g_seed_valid
      localparam integer INNER_INDEX = seed / N_LIST;
      localparam integer SECOND_INDEX = seed % N_LIST;

      assign seed_valid_next[seed] = (inner_count > INNER_INDEX[LIST_COUNT_W-1:0]) &&
          (second_count > SECOND_INDEX[LIST_COUNT_W-1:0]);
    end

    for (layer = 0; layer < N_OUTER; layer = layer + 1) begin : g_outer_valid
      for (entry = 0; entry < N_LIST; entry = entry + 1) begin : g_entry
        if (OUTER_BASE + layer < N_LAYER) begin : g_present
          assign outer_valid_next[layer*N_LIST+entry] = outer_sel[OUTER_BASE+layer] &&
              (layer_count[(OUTER_BASE+layer)*LIST_COUNT_W+:LIST_COUNT_W] > entry);
        end else begin : g_none
          assign outer_valid_next[layer*N_LIST+entry] = 1'b0;
        end
      end
    end
  endgenerate

  // CANDIDATE CONTEXT
  // Stage s of every pipeline below sits at slice s - 1.
  reg [LAST_STAGE:1] valid_pipe_reg;
  reg [LAST_STAGE*CONTEXT_W-1:0] context_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LAST_STAGE{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LAST_STAGE-1:1], s_cl_valid};
    end
  end

  always @(posedge clk) begin
    context_pipe_reg <= {
      context_pipe_reg[(LAST_STAGE-1)*CONTEXT_W-1:0],
      second_sel,
      inner_sel,
      s_cl_bin,
      s_cl_col,
      s_cl_rank,
      s_cl_tag
    };
  end

  // LISTS
  // The lists travel with their candidate in flops, stage by stage. A RAM
  // would need the full list width on both ports every cycle, which tiles
  // into far more macro area than these registers.
  reg [LAST_STAGE*LIST_W-1:0] list_pipe_reg;
  wire [LIST_W-1:0] list_1;
  wire [LIST_W-1:0] list_5;
  wire [LIST_W-1:0] list_last;

  always @(posedge clk) begin
    list_pipe_reg <= {list_pipe_reg[(LAST_STAGE-1)*LIST_W-1:0], s_cl_list};
  end

  assign list_1 = list_pipe_reg[LIST_W-1:0];
  assign list_5 = list_pipe_reg[(DELTA_STAGE-1)*LIST_W+:LIST_W];
  assign list_last = list_pipe_reg[(LAST_STAGE-1)*LIST_W+:LIST_W];

  // STAGE 1: SEED DIFFERENCES
  wire [N_LAYER-1:0] inner_sel_1;
  wire [N_LAYER-1:0] second_sel_1;
  reg [N_LIST*Z_W-1:0] z_inner;
  reg [N_LIST*Z_W-1:0] z_second;
  reg [INV_DR_W-1:0] pair_inv_dr;
  reg [N_SEED-1:0] seed_valid_reg;
  integer seed_layer;
  integer seed_entry;
  integer low_layer;
  integer high_layer;
  integer pair;

  assign inner_sel_1  = context_pipe_reg[CONTEXT_INNER_LSB+:N_LAYER];
  assign second_sel_1 = context_pipe_reg[CONTEXT_SECOND_LSB+:N_LAYER];

  always @(posedge clk) begin
    seed_valid_reg <= seed_valid_next;
  end

  always @(*) begin
    z_inner  = {(N_LIST * Z_W) {1'b0}};
    z_second = {(N_LIST * Z_W) {1'b0}};
    for (seed_layer = 0; seed_layer < N_LAYER; seed_layer = seed_layer + 1) begin
      for (seed_entry = 0; seed_entry < N_LIST; seed_entry = seed_entry + 1) begin
        z_inner[seed_entry*Z_W+:Z_W] = z_inner[seed_entry*Z_W+:Z_W] |
            ({Z_W{inner_sel_1[seed_layer]}} &
            list_1[(seed_layer*N_LIST+seed_entry)*LSTUB_W+LS_Z_LSB+:Z_W]);
        z_second[seed_entry*Z_W+:Z_W] = z_second[seed_entry*Z_W+:Z_W] |
            ({Z_W{second_sel_1[seed_layer]}} &
            list_1[(seed_layer*N_LIST+seed_entry)*LSTUB_W+LS_Z_LSB+:Z_W]);
      end
    end
  end

  // Pair index p runs over (a, b), a < b, in the INV_DR register order.
  always @(*) begin
    pair_inv_dr = {INV_DR_W{1'b0}};
    pair = 0;
    for (low_layer = 0; low_layer < N_LAYER; low_layer = low_layer + 1) begin
      for (high_layer = low_layer + 1; high_layer < N_LAYER; high_layer = high_layer + 1) begin
        pair_inv_dr = pair_inv_dr |
            ({INV_DR_W{inner_sel_1[low_layer] && second_sel_1[high_layer]}} &
            cfg_inv_dr[pair*INV_DR_W+:INV_DR_W]);
        pair = pair + 1;
      end
    end
  end

  wire [N_SEED*DZ_W-1:0] dz_next;

  generate
    for (seed = 0; seed < N_SEED; seed = seed + 1) begin : g_seed_input
      localparam integer INNER_INDEX = seed / N_LIST;
      localparam integer SECOND_INDEX = seed % N_LIST;
      wire [Z_W-1:0] z_first;
      wire [Z_W-1:0] z_last;

      assign z_first = z_inner[INNER_INDEX*Z_W+:Z_W];
      assign z_last = z_second[SECOND_INDEX*Z_W+:Z_W];
      assign dz_next[seed*DZ_W+:DZ_W] = {z_last[Z_W-1], z_last} - {z_first[Z_W-1], z_first};
    end
  endgenerate

  // STAGE 2 INPUTS TO THE SEEDS
  reg [N_SEED*DZ_W-1:0] dz_reg;
  reg [N_SEED-1:0] seed_valid_2_reg;
  reg [INV_DR_W-1:0] inv_dr_reg;

  always @(posedge clk) begin
    dz_reg <= dz_next;
    seed_valid_2_reg <= seed_valid_reg;
    inv_dr_reg <= pair_inv_dr;
  end

  // STAGE 3: INNER RADIUS
  wire [N_LAYER-1:0] inner_sel_3;
  reg [R_W-1:0] r_nom_inner;
  reg [R_W-1:0] r_nom_inner_reg;
  integer radius_layer;

  assign inner_sel_3 = context_pipe_reg[2*CONTEXT_W+CONTEXT_INNER_LSB+:N_LAYER];

  always @(*) begin
    r_nom_inner = {R_W{1'b0}};
    for (radius_layer = 0; radius_layer < N_LAYER; radius_layer = radius_layer + 1) begin
      r_nom_inner = r_nom_inner |
          ({R_W{inner_sel_3[radius_layer]}} & cfg_r_nom[radius_layer*R_W+:R_W]);
    end
  end

  always @(posedge clk) begin
    r_nom_inner_reg <= r_nom_inner;
  end

  // STAGES 1 TO 7: OUTER STUBS IN USE
  localparam integer OUTER_VALID_W = N_OUTER * N_LIST;
  reg [OUTER_STAGE*OUTER_VALID_W-1:0] outer_valid_pipe_reg;

  always @(posedge clk) begin
    outer_valid_pipe_reg <= {
      outer_valid_pipe_reg[(OUTER_STAGE-1)*OUTER_VALID_W-1:0], outer_valid_next
    };
  end

  // STAGE 5: OUTER STUB TERMS
  // Each outer stub is referred to each inner stub once here, and the four
  // seeds that share an inner stub share these terms.
  localparam integer TERM_W = N_OUTER * N_LIST * DELTA_W;
  wire [N_LAYER-1:0] inner_sel_5;
  reg [N_LIST*Z_W-1:0] z_inner_5;
  integer height_layer;
  integer list_entry;

  assign inner_sel_5 = context_pipe_reg[(DELTA_STAGE-1)*CONTEXT_W+CONTEXT_INNER_LSB+:N_LAYER];

  always @(*) begin
    z_inner_5 = {(N_LIST * Z_W) {1'b0}};
    for (height_layer = 0; height_layer < N_LAYER; height_layer = height_layer + 1) begin
      for (list_entry = 0; list_entry < N_LIST; list_entry = list_entry + 1) begin
        z_inner_5[list_entry*Z_W+:Z_W] = z_inner_5[list_entry*Z_W+:Z_W] |
            ({Z_W{inner_sel_5[height_layer]}} &
            list_5[(height_layer*N_LIST+list_entry)*LSTUB_W+LS_Z_LSB+:Z_W]);
      end
    end
  end

  wire [N_LIST*TERM_W-1:0] delta_next;
  reg  [N_LIST*TERM_W-1:0] delta_reg;

  genvar first;
  genvar term;
  generate
    for (first = 0; first < N_LIST; first = first + 1) begin : g_term_inner
      wire [Z_W-1:0] z_first;

      assign z_first = z_inner_5[first*Z_W+:Z_W];

      for (term = 0; term < N_OUTER * N_LIST; term = term + 1) begin : g_term
        wire [Z_W-1:0] z_term;

        if (OUTER_BASE * N_LIST + term < N_LAYER * N_LIST) begin : g_stub
          assign z_term = list_5[(OUTER_BASE*N_LIST+term)*LSTUB_W+LS_Z_LSB+:Z_W];
        end else begin : g_none
          assign z_term = {Z_W{1'b0}};
        end
        assign delta_next[first*TERM_W+term*DELTA_W+:DELTA_W] =
            {z_term[Z_W-1], z_term} - {z_first[Z_W-1], z_first};
      end
    end
  endgenerate

  always @(posedge clk) begin
    delta_reg <= delta_next;
  end

  // OUTER LAYER CONSTANTS
  wire [N_OUTER*R_W-1:0] r_nom_outer;
  wire [N_OUTER*WIN16_W-1:0] z_win_outer;

  generate
    for (layer = 0; layer < N_OUTER; layer = layer + 1) begin : g_outer_cfg
      if (OUTER_BASE + layer < N_LAYER) begin : g_present
        assign r_nom_outer[layer*R_W+:R_W] = cfg_r_nom[(OUTER_BASE+layer)*R_W+:R_W];
        assign z_win_outer[layer*WIN16_W+:WIN16_W] = cfg_z_win[(OUTER_BASE+layer)*WIN16_W+:WIN16_W];
      end else begin : g_none
        assign r_nom_outer[layer*R_W+:R_W] = {R_W{1'b0}};
        assign z_win_outer[layer*WIN16_W+:WIN16_W] = {WIN16_W{1'b0}};
      end
    end
  endgenerate

  // SEEDS
  wire [N_SEED-1:0] seed_eligible;
  wire [N_SEED*KEY_W-1:0] seed_key;
  wire [N_SEED*COT_W-1:0] seed_cot;
  wire [N_SEED*Z_W-1:0] seed_z0;
  wire [N_SEED*N_OUTER-1:0] seed_joined;
  wire [N_SEED*N_OUTER*PICK_W-1:0] seed_pick;

  generate
    for (seed = 0; seed < N_SEED; seed = seed + 1) begin : g_seed
      wire [  LAYERS_W-1:0] layers;
      wire [RESIDUAL_W-1:0] residual;

      mtf_rz_seed u_seed (
          .clk           (clk),
          .seed_valid    (seed_valid_2_reg[seed]),
          .dz            (dz_reg[seed*DZ_W+:DZ_W]),
          .inv_dr        (inv_dr_reg),
          .r_nom_inner   (r_nom_inner_reg),
          .z_inner       (z_inner_5[(seed/N_LIST)*Z_W+:Z_W]),
          .delta         (delta_reg[(seed/N_LIST)*TERM_W+:TERM_W]),
          .outer_valid   (outer_valid_pipe_reg[(OUTER_STAGE-1)*OUTER_VALID_W+:OUTER_VALID_W]),
          .r_nom_outer   (r_nom_outer),
          .z_win_outer   (z_win_outer),
          .cfg_z0_win    (cfg_z0_win),
          .cfg_cot_win   (cfg_cot_win),
          .cfg_min_layers(cfg_min_layers),
          .eligible      (seed_eligible[seed]),
          .layers        (layers),
          .residual      (residual),
          .cot           (seed_cot[seed*COT_W+:COT_W]),
          .z0            (seed_z0[seed*Z_W+:Z_W]),
          .joined        (seed_joined[seed*N_OUTER+:N_OUTER]),
          .pick          (seed_pick[seed*N_OUTER*PICK_W+:N_OUTER*PICK_W])
      );

      // more layers first, then the smaller residual sum
      assign seed_key[seed*KEY_W+:KEY_W] = {~layers, residual};
    end
  endgenerate

  // STAGE 9: SEED ORDER
  // better_reg holds one bit per seed pair (s, u), s < u, set when seed s
  // ranks above seed u. An equal key ranks the lower seed index first.
  wire [N_BETTER-1:0] better_next;
  reg [N_BETTER-1:0] better_reg;
  reg [N_SEED-1:0] eligible_reg;
  reg [N_SEED*COT_W-1:0] cot_reg;
  reg [N_SEED*Z_W-1:0] z0_reg;
  reg [N_SEED*N_OUTER-1:0] joined_reg;
  reg [N_SEED*N_OUTER*PICK_W-1:0] pick_reg;

  genvar low;
  genvar high;
  generate
    for (low = 0; low < N_SEED; low = low + 1) begin : g_low
      for (high = low + 1; high < N_SEED; high = high + 1) begin : g_high
        assign better_next[low*(2*N_SEED-low-1)/2+(high-low-1)] =
            seed_key[low*KEY_W+:KEY_W] <= seed_key[high*KEY_W+:KEY_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    better_reg <= better_next;
    eligible_reg <= seed_eligible;
    cot_reg <= seed_cot;
    z0_reg <= seed_z0;
    joined_reg <= seed_joined;
    pick_reg <= seed_pick;
  end

  // STAGE 10: COMBINATIONS
  // A seed takes combination c when exactly c eligible seeds rank above it.
  wire [N_SEED*RANK_COUNT_W-1:0] seed_place;

  genvar other;
  generate
    for (seed = 0; seed < N_SEED; seed = seed + 1) begin : g_place
      wire [N_SEED-1:0] above;
      reg [RANK_COUNT_W-1:0] place;
      integer index;

      for (other = 0; other < N_SEED; other = other + 1) begin : g_other
        if (other < seed) begin : g_lower
          assign above[other] = eligible_reg[other] &&
              better_reg[other*(2*N_SEED-other-1)/2+(seed-other-1)];
        end else if (other > seed) begin : g_higher
          assign above[other] = eligible_reg[other] &&
              !better_reg[seed*(2*N_SEED-seed-1)/2+(other-seed-1)];
        end else begin : g_self
          assign above[other] = 1'b0;
        end
      end

      always @(*) begin
        place = {RANK_COUNT_W{1'b0}};
        for (index = 0; index < N_SEED; index = index + 1) begin
          place = place + above[index];
        end
      end

      assign seed_place[seed*RANK_COUNT_W+:RANK_COUNT_W] = place;
    end
  endgenerate

  wire [CONTEXT_W-1:0] context_last;
  wire [N_LAYER-1:0] inner_last;
  wire [N_LAYER-1:0] second_last;
  wire [N_COMB-1:0] job_valid_next;
  wire [N_COMB*JOB_W-1:0] job_data_next;

  assign context_last = context_pipe_reg[(LAST_STAGE-1)*CONTEXT_W+:CONTEXT_W];
  assign inner_last   = context_last[CONTEXT_INNER_LSB+:N_LAYER];
  assign second_last  = context_last[CONTEXT_SECOND_LSB+:N_LAYER];

  genvar comb;
  generate
    for (comb = 0; comb < N_COMB; comb = comb + 1) begin : g_comb
      wire [N_SEED-1:0] chosen;
      wire [N_SEED*PICK_W-1:0] seed_inner_index;
      wire [N_SEED*PICK_W-1:0] seed_second_index;
      reg [COT_W-1:0] cot;
      reg [Z_W-1:0] z0;
      reg [N_OUTER-1:0] joined;
      reg [N_OUTER*PICK_W-1:0] pick;
      reg [PICK_W-1:0] inner_index;
      reg [PICK_W-1:0] second_index;
      wire [N_LAYER-1:0] mask;
      wire [N_LAYER*LSTUB_W-1:0] stubs;
      wire [FIT_ID_W-1:0] fit_id;
      integer index;

      for (seed = 0; seed < N_SEED; seed = seed + 1) begin : g_chosen
        assign chosen[seed] = eligible_reg[seed] &&
            (seed_place[seed*RANK_COUNT_W+:RANK_COUNT_W] == comb);
      end

      for (seed = 0; seed < N_SEED; seed = seed + 1) begin : g_seed_index
        localparam integer INNER_INDEX = seed / N_LIST;
        localparam integer SECOND_INDEX = seed % N_LIST;

        assign seed_inner_index[seed*PICK_W+:PICK_W]  = INNER_INDEX[PICK_W-1:0];
        assign seed_second_index[seed*PICK_W+:PICK_W] = SECOND_INDEX[PICK_W-1:0];
      end

      always @(*) begin
        cot = {COT_W{1'b0}};
        z0 = {Z_W{1'b0}};
        joined = {N_OUTER{1'b0}};
        pick = {(N_OUTER * PICK_W) {1'b0}};
        inner_index = {PICK_W{1'b0}};
        second_index = {PICK_W{1'b0}};
        for (index = 0; index < N_SEED; index = index + 1) begin
          cot = cot | ({COT_W{chosen[index]}} & cot_reg[index*COT_W+:COT_W]);
          z0 = z0 | ({Z_W{chosen[index]}} & z0_reg[index*Z_W+:Z_W]);
          joined = joined | ({N_OUTER{chosen[index]}} & joined_reg[index*N_OUTER+:N_OUTER]);
          pick = pick | ({(N_OUTER * PICK_W) {chosen[index]}} &
              pick_reg[index*N_OUTER*PICK_W+:N_OUTER*PICK_W]);
          inner_index = inner_index |
              ({PICK_W{chosen[index]}} & seed_inner_index[index*PICK_W+:PICK_W]);
          second_index = second_index |
              ({PICK_W{chosen[index]}} & seed_second_index[index*PICK_W+:PICK_W]);
        end
      end

      // one list stub per layer of the combination
      for (layer = 0; layer < N_LAYER; layer = layer + 1) begin : g_layer_stub
        wire outer_joined;
        wire [PICK_W-1:0] outer_pick;
        wire [PICK_W-1:0] stub_index;
        wire [N_LIST*LSTUB_W-1:0] layer_list;

        if (layer >= OUTER_BASE) begin : g_outer
          assign outer_joined = joined[layer-OUTER_BASE];
          assign outer_pick   = pick[(layer-OUTER_BASE)*PICK_W+:PICK_W];
        end else begin : g_seed_only
          assign outer_joined = 1'b0;
          assign outer_pick   = {PICK_W{1'b0}};
        end

        assign mask[layer] = inner_last[layer] || second_last[layer] || outer_joined;
        assign stub_index = inner_last[layer] ? inner_index :
            second_last[layer] ? second_index : outer_pick;
        assign layer_list = list_last[layer*N_LIST*LSTUB_W+:N_LIST*LSTUB_W];
        assign stubs[layer*LSTUB_W+:LSTUB_W] =
            mask[layer] ? layer_list[stub_index*LSTUB_W+:LSTUB_W] : {LSTUB_W{1'b0}};
      end

      assign fit_id = {context_last[CONTEXT_RANK_LSB+:RANK_W], comb == 1};

      assign job_valid_next[comb] = valid_pipe_reg[LAST_STAGE] && (|chosen);
      assign job_data_next[comb*JOB_W+JB_FIT_ID_LSB+:FIT_ID_W] = fit_id;
      assign job_data_next[comb*JOB_W+JB_COL_LSB+:COL_W] = context_last[CONTEXT_COL_LSB+:COL_W];
      assign job_data_next[comb*JOB_W+JB_BIN_LSB+:BIN_W] = context_last[CONTEXT_BIN_LSB+:BIN_W];
      assign job_data_next[comb*JOB_W+JB_COT_LSB+:COT_W] = cot;
      assign job_data_next[comb*JOB_W+JB_Z0_LSB+:Z_W] = z0;
      assign job_data_next[comb*JOB_W+JB_MASK_LSB+:N_LAYER] = mask;
      assign job_data_next[comb*JOB_W+JB_STUB_LSB+:N_LAYER*LSTUB_W] = stubs;
    end
  endgenerate

  // JOB OUTPUT
  reg [N_COMB-1:0] job_valid_reg;
  reg [N_COMB*JOB_W-1:0] job_data_reg;
  reg [TAG_W-1:0] job_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= {N_COMB{1'b0}};
    end else begin
      job_valid_reg <= job_valid_next;
    end
  end

  always @(posedge clk) begin
    job_data_reg <= job_data_next;
    job_tag_reg  <= context_last[CONTEXT_TAG_LSB+:TAG_W];
  end

  assign m_job_valid = job_valid_reg;
  assign m_job_data  = job_data_reg;
  assign m_job_tag   = job_tag_reg;

  // EVENT MARKER
  localparam integer MARKER_W = TAG_W + EVF_W;
  reg [MARKER_DELAY-1:0] marker_valid_reg;
  reg [MARKER_DELAY*MARKER_W-1:0] marker_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      marker_valid_reg <= {MARKER_DELAY{1'b0}};
    end else begin
      marker_valid_reg <= {marker_valid_reg[MARKER_DELAY-2:0], s_cev_valid};
    end
  end

  always @(posedge clk) begin
    marker_pipe_reg <= {marker_pipe_reg[(MARKER_DELAY-1)*MARKER_W-1:0], s_cev_flags, s_cev_tag};
  end

  assign m_jev_valid = marker_valid_reg[MARKER_DELAY-1];
  assign m_jev_tag   = marker_pipe_reg[(MARKER_DELAY-1)*MARKER_W+:TAG_W];
  assign m_jev_flags = marker_pipe_reg[(MARKER_DELAY-1)*MARKER_W+TAG_W+:EVF_W];

endmodule
