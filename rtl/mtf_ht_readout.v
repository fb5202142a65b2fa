// Hough readout: layer counts, suppression, ranked store and candidate records.

module mtf_ht_readout (
    clk,
    rst_n,
    s_evt_start,
    s_evt_tag,
    s_evt_page,
    s_good_valid,
    s_good_tag,
    s_good_mask,
    cfg_ht_thresh,
    cfg_r_nom,
    cfg_ht_kr,
    cfg_collect_margin,
    rd_en,
    rd_page,
    rd_pair,
    rd_lower,
    rd_upper,
    m_cand_valid,
    m_cand_tag,
    m_cand_count,
    m_cand_ovf,
    m_cand_data
);

  `include "mtf_defs.vh"

`ifdef MTF_WIDE
  localparam integer STAGE_PAIRS = 2;  // column pairs read per cycle
`else
  localparam integer STAGE_PAIRS = 1;
`endif
  localparam integer N_COL_PAIR = N_COL / 2;
  localparam integer N_STAGE = N_COL_PAIR / STAGE_PAIRS;
  localparam integer STAGE_SHIFT = $clog2(STAGE_PAIRS);
  localparam integer PAIR_W = COL_W - 1;
  localparam integer COLUMN_W = N_LANE * N_BIN;
  localparam integer STAGE_W = STAGE_PAIRS * COLUMN_W;  // pair p at p * COLUMN_W
  localparam integer CELL_COUNT_W = CR_WIN_LSB - CR_COUNT_LSB;
  localparam integer COUNT_COL_W = N_BIN * CELL_COUNT_W;
  localparam integer HALF_BIN = N_BIN / 2;
  localparam integer STAGE_COUNT_W = STAGE_PAIRS * COUNT_COL_W;
  localparam integer N_SRC = STAGE_PAIRS * N_BIN;  // bin pairs of the columns in scan order

  // SCHEDULE, CYCLES AFTER S_F
  // The last stub of the window is registered at S_F + 36 and written into wave stage k at
  // the end of S_F + 37 + k, so stage k is read at READ_START + k. The array takes the
  // request one cycle earlier.
  localparam integer EVT_DELAY = 1;  // s_evt_start
  localparam integer READ_START = T_STUB_CLOSE + 3;
  localparam integer REQUEST_START = READ_START - 1;  // sequencer step 0
  localparam integer OUT_STEP = T_CAND_READY - REQUEST_START;  // m_cand_valid, in steps
  localparam integer WAIT_W = $clog2(REQUEST_START);
  localparam integer STEP_W = $clog2(OUT_STEP + 1);
  localparam integer WAIT_FIRST_INT = EVT_DELAY + 1;
  localparam integer LAUNCH_INT = REQUEST_START - 1;
  localparam integer LAST_STEP_INT = OUT_STEP - 1;
  localparam integer LAST_PAIR_INT = N_COL_PAIR - STAGE_PAIRS;  // first pair of the last stage
  localparam [WAIT_W-1:0] WAIT_FIRST = WAIT_FIRST_INT[WAIT_W-1:0];
  localparam [WAIT_W-1:0] LAUNCH = LAUNCH_INT[WAIT_W-1:0];
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INT[STEP_W-1:0];
  localparam [STEP_W-1:0] READ_STEPS = N_STAGE[STEP_W-1:0];
  localparam [PAIR_W-1:0] LAST_PAIR = LAST_PAIR_INT[PAIR_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire s_evt_start;
  input wire [TAG_W-1:0] s_evt_tag;
  input wire s_evt_page;
  input wire s_good_valid;
  input wire [TAG_W-1:0] s_good_tag;
  input wire [N_LANE-1:0] s_good_mask;
  input wire [CELL_COUNT_W-1:0] cfg_ht_thresh;
  input wire [N_LAYER*R_W-1:0] cfg_r_nom;
  input wire [HT_KR_W-1:0] cfg_ht_kr;
  input wire [WIN16_W-1:0] cfg_collect_margin;
  output wire rd_en;
  output wire rd_page;
  output wire [PAIR_W-1:0] rd_pair;
  input wire [STAGE_W-1:0] rd_lower;
  input wire [STAGE_W-1:0] rd_upper;
  output reg m_cand_valid;
  output reg [TAG_W-1:0] m_cand_tag;
  output reg [NCAND_W-1:0] m_cand_count;
  output reg m_cand_ovf;
  output wire [N_CAND*CREC_W-1:0] m_cand_data;

  function automatic [CELL_COUNT_W-1:0] layer_count;
    input [N_LANE-1:0] lanes;
    integer layer;
    begin
      layer_count = {CELL_COUNT_W{1'b0}};
      for (layer = 0; layer < N_LAYER; layer = layer + 1) begin
        layer_count = layer_count +
            {{(CELL_COUNT_W - 1) {1'b0}}, |lanes[LANES_PER_LAYER*layer+:LANES_PER_LAYER]};
      end
    end
  endfunction

  // LAUNCH
  // The next event can start before this one is launched, so the launch keeps its own copy
  // of the tag and page.
  reg               wait_active_reg;
  reg  [WAIT_W-1:0] wait_count_reg;
  reg  [ TAG_W-1:0] wait_tag_reg;
  reg               wait_page_reg;

  wire              launch = wait_active_reg && wait_count_reg == LAUNCH;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_active_reg <= 1'b0;
      wait_count_reg  <= {WAIT_W{1'b0}};
      wait_tag_reg    <= {TAG_W{1'b0}};
      wait_page_reg   <= 1'b0;
    end else if (s_evt_start) begin
      wait_active_reg <= 1'b1;
      wait_count_reg  <= WAIT_FIRST;
      wait_tag_reg    <= s_evt_tag;
      wait_page_reg   <= s_evt_page;
    end else if (launch) begin
      wait_active_reg <= 1'b0;
    end else if (wait_active_reg) begin
      wait_count_reg <= wait_count_reg + 1'b1;
    end
  end

  // SEQUENCER
  reg              seq_active_reg;
  reg [STEP_W-1:0] seq_step_reg;
  reg [ TAG_W-1:0] seq_tag_reg;
  reg              seq_page_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_active_reg <= 1'b0;
      seq_step_reg   <= {STEP_W{1'b0}};
      seq_tag_reg    <= {TAG_W{1'b0}};
      seq_page_reg   <= 1'b0;
    end else if (launch) begin
      seq_active_reg <= 1'b1;
      seq_step_reg   <= {STEP_W{1'b0}};
      seq_tag_reg    <= wait_tag_reg;
      seq_page_reg   <= wait_page_reg;
    end else if (seq_active_reg) begin
      seq_active_reg <= seq_step_reg != LAST_STEP;
      seq_step_reg   <= seq_step_reg + 1'b1;
    end
  end

  assign rd_en   = seq_active_reg && seq_step_reg < READ_STEPS;
  assign rd_page = seq_page_reg;
  assign rd_pair = seq_step_reg[PAIR_W-1:0] << STAGE_SHIFT;

  // GOOD LANES
  reg [N_LANE-1:0] good_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      good_reg <= {N_LANE{1'b0}};
    end else if (s_good_valid) begin
      good_reg <= s_good_mask;
    end
  end

  wire                     unused_good_tag = ^s_good_tag;

  // LAYER COUNTS
  // Counts of three stages are held: the stage being evaluated and both neighbours. The cycle
  // after the last stage reads nothing, which gives its outer pair an empty outer neighbour.
  reg                      read_real_reg;
  reg  [       PAIR_W-1:0] read_pair_reg;
  reg                      count0_real_reg;
  reg                      count1_real_reg;
  reg  [       PAIR_W-1:0] count0_pair_reg;
  reg  [       PAIR_W-1:0] count1_pair_reg;
  reg  [STAGE_COUNT_W-1:0] count0_lower_reg;
  reg  [STAGE_COUNT_W-1:0] count0_upper_reg;
  reg  [STAGE_COUNT_W-1:0] count1_lower_reg;
  reg  [STAGE_COUNT_W-1:0] count1_upper_reg;
  reg  [  COUNT_COL_W-1:0] count2_lower_reg;  // outer pair of the earlier stage
  reg  [  COUNT_COL_W-1:0] count2_upper_reg;

  reg  [STAGE_COUNT_W-1:0] read_lower_count;
  reg  [STAGE_COUNT_W-1:0] read_upper_count;

  always @* begin : read_counts
    integer stage_pair;
    integer bin;
    integer lane;
    reg [N_LANE-1:0] lower_lanes;
    reg [N_LANE-1:0] upper_lanes;
    for (stage_pair = 0; stage_pair < STAGE_PAIRS; stage_pair = stage_pair + 1) begin
      for (bin = 0; bin < N_BIN; bin = bin + 1) begin
        for (lane = 0; lane < N_LANE; lane = lane + 1) begin
          lower_lanes[lane] = rd_lower[stage_pair*COLUMN_W+lane*N_BIN+bin];
          upper_lanes[lane] = rd_upper[stage_pair*COLUMN_W+lane*N_BIN+bin];
        end
        read_lower_count[(stage_pair*N_BIN+bin)*CELL_COUNT_W+:CELL_COUNT_W] =
            layer_count(lower_lanes & good_reg);
        read_upper_count[(stage_pair*N_BIN+bin)*CELL_COUNT_W+:CELL_COUNT_W] =
            layer_count(upper_lanes & good_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_real_reg   <= 1'b0;
      count0_real_reg <= 1'b0;
      count1_real_reg <= 1'b0;
    end else begin
      read_real_reg   <= rd_en;
      count0_real_reg <= read_real_reg;
      count1_real_reg <= count0_real_reg;
    end
  end

  always @(posedge clk) begin
    read_pair_reg    <= rd_pair;
    count0_pair_reg  <= read_pair_reg;
    count1_pair_reg  <= count0_pair_reg;
    count0_lower_reg <= read_lower_count;
    count0_upper_reg <= read_upper_count;
    count1_lower_reg <= count0_lower_reg;
    count1_upper_reg <= count0_upper_reg;
    count2_lower_reg <= count1_lower_reg[(STAGE_PAIRS-1)*COUNT_COL_W+:COUNT_COL_W];
    count2_upper_reg <= count1_upper_reg[(STAGE_PAIRS-1)*COUNT_COL_W+:COUNT_COL_W];
  end

  // SUPPRESSION
  // The two centre columns are each other's neighbours. Elsewhere the inner neighbour of a
  // column is earlier in the scan and the outer one later. Within a stage the neighbours of
  // a pair are the pairs before and after it, and the first and last pairs reach into the
  // stages on either side.
  wire                         first_pair = count1_pair_reg == {PAIR_W{1'b0}};
  wire [STAGE_PAIRS*N_BIN-1:0] kept_lower;
  wire [STAGE_PAIRS*N_BIN-1:0] kept_upper;

  genvar pair;
  generate
    for (pair = 0; pair < STAGE_PAIRS; pair = pair + 1) begin : gen_pair
      wire [COUNT_COL_W-1:0] lower_count = count1_lower_reg[pair*COUNT_COL_W+:COUNT_COL_W];
      wire [COUNT_COL_W-1:0] upper_count = count1_upper_reg[pair*COUNT_COL_W+:COUNT_COL_W];
      wire [COUNT_COL_W-1:0] lower_inner;
      wire [COUNT_COL_W-1:0] upper_inner;
      wire [COUNT_COL_W-1:0] lower_outer;
      wire [COUNT_COL_W-1:0] upper_outer;

      if (pair == 0) begin : gen_inner
        assign lower_inner = first_pair ? {COUNT_COL_W{1'b0}} : count2_lower_reg;
        assign upper_inner = first_pair ? count1_lower_reg[0+:COUNT_COL_W] : count2_upper_reg;
      end else begin : gen_inner
        assign lower_inner = count1_lower_reg[(pair-1)*COUNT_COL_W+:COUNT_COL_W];
        assign upper_inner = count1_upper_reg[(pair-1)*COUNT_COL_W+:COUNT_COL_W];
      end

      if (pair == STAGE_PAIRS - 1) begin : gen_outer
        assign lower_outer = count0_lower_reg[0+:COUNT_COL_W];
        assign upper_outer = count0_upper_reg[0+:COUNT_COL_W];
      end else begin : gen_outer
        assign lower_outer = count1_lower_reg[(pair+1)*COUNT_COL_W+:COUNT_COL_W];
        assign upper_outer = count1_upper_reg[(pair+1)*COUNT_COL_W+:COUNT_COL_W];
      end

      mtf_ht_suppress u_suppress_lower (
          .thresh       (cfg_ht_thresh),
          .cur_count    (lower_count),
          .earlier_count(lower_inner),
          .later_count  (lower_outer),
          .extra_count  (pair == 0 && first_pair ? upper_count : {COUNT_COL_W{1'b0}}),
          .kept         (kept_lower[pair*N_BIN+:N_BIN])
      );

      mtf_ht_suppress u_suppress_upper (
          .thresh       (cfg_ht_thresh),
          .cur_count    (upper_count),
          .earlier_count(upper_inner),
          .later_count  (upper_outer),
          .extra_count  ({COUNT_COL_W{1'b0}}),
          .kept         (kept_upper[pair*N_BIN+:N_BIN])
      );
    end
  endgenerate

  // BIN PAIRS
  // Two cells next to each other in a column are never both kept, so each bin pair gives at
  // most one source to the store. The sources of a stage are its columns in scan order.
  reg                     pick_valid_reg;
  reg                     pick_first_reg;
  reg                     pick_last_reg;
  reg [       PAIR_W-1:0] pick_pair_reg;
  reg [        N_SRC-1:0] pick_kept_reg;
  reg [        N_SRC-1:0] pick_odd_reg;
  reg [STAGE_COUNT_W-1:0] pick_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= count1_real_reg;
    end
  end

  always @(posedge clk) begin : bin_pairs
    integer stage_pair;
    integer source;
    integer even;
    integer base;  // lower column's source, the upper column's is HALF_BIN later
    for (stage_pair = 0; stage_pair < STAGE_PAIRS; stage_pair = stage_pair + 1) begin
      for (source = 0; source < HALF_BIN; source = source + 1) begin
        even = 2 * source;
        base = 2 * stage_pair * HALF_BIN + source;
        pick_kept_reg[base] <= kept_lower[stage_pair*N_BIN+even] | kept_lower[stage_pair*N_BIN+even+1];
        pick_odd_reg[base] <= kept_lower[stage_pair*N_BIN+even+1];
        pick_count_reg[base*CELL_COUNT_W+:CELL_COUNT_W] <= kept_lower[stage_pair*N_BIN+even+1] ?
            count1_lower_reg[(stage_pair*N_BIN+even+1)*CELL_COUNT_W+:CELL_COUNT_W] :
            count1_lower_reg[(stage_pair*N_BIN+even)*CELL_COUNT_W+:CELL_COUNT_W];
        pick_kept_reg[base+HALF_BIN] <= kept_upper[stage_pair*N_BIN+even] |
            kept_upper[stage_pair*N_BIN+even+1];
        pick_odd_reg[base+HALF_BIN] <= kept_upper[stage_pair*N_BIN+even+1];
        pick_count_reg[(base+HALF_BIN)*CELL_COUNT_W+:CELL_COUNT_W] <=
            kept_upper[stage_pair*N_BIN+even+1] ?
            count1_upper_reg[(stage_pair*N_BIN+even+1)*CELL_COUNT_W+:CELL_COUNT_W] :
            count1_upper_reg[(stage_pair*N_BIN+even)*CELL_COUNT_W+:CELL_COUNT_W];
      end
    end
    pick_first_reg <= first_pair;
    pick_last_reg  <= count1_pair_reg == LAST_PAIR;
    pick_pair_reg  <= count1_pair_reg;
  end

  // RANKED STORE
  wire [N_CAND*CR_WIN_LSB-1:0] list;
  wire [          NCAND_W-1:0] list_count;
  wire                         list_ovf;
  wire                         list_done;

  mtf_ht_rank u_rank (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pick_valid_reg),
      .s_first(pick_first_reg),
      .s_last (pick_last_reg),
      .s_pair (pick_pair_reg),
      .s_kept (pick_kept_reg),
      .s_odd  (pick_odd_reg),
      .s_count(pick_count_reg),
      .m_list (list),
      .m_count(list_count),
      .m_ovf  (list_ovf),
      .m_done (list_done)
  );

  // RECORDS
  mtf_ht_window u_window (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_start           (list_done),
      .s_list            (list),
      .cfg_r_nom         (cfg_r_nom),
      .cfg_ht_kr         (cfg_ht_kr),
      .cfg_collect_margin(cfg_collect_margin),
      .m_records         (m_cand_data)
  );

  // OUTPUT
  always @(posedge clk) begin
    if (!rst_n) begin
      m_cand_valid <= 1'b0;
      m_cand_tag   <= {TAG_W{1'b0}};
      m_cand_count <= {NCAND_W{1'b0}};
      m_cand_ovf   <= 1'b0;
    end else begin
      m_cand_valid <= seq_active_reg && seq_step_reg == LAST_STEP;
      if (seq_active_reg && seq_step_reg == LAST_STEP) begin
        m_cand_tag   <= seq_tag_reg;
        m_cand_count <= list_count;
        m_cand_ovf   <= list_ovf;
      end
    end
  end

endmodule
