// Send order of the kept fits of one event, a fixed number of fits per cycle.

module mtf_track_sel_rank (
    clk,
    rst_n,
    load,
    load_kept,
    load_sat,
    load_tri,
    load_set,
    load_event,
    free,
    map_we,
    map_set,
    map_rank,
    map_entry,
    result_valid,
    result_event,
    result_n_tracks,
    result_ovf,
    result_sat
);

  `include "mtf_defs.vh"

  localparam integer ENTRY_W = $clog2(N_FIT);
  localparam integer TRI_W = N_FIT * (N_FIT - 1) / 2;
  localparam integer LANES = 8;  // fits ranked per cycle
  localparam integer STEPS = (N_FIT + LANES - 1) / LANES;
  localparam integer STEP_W = STEPS > 1 ? $clog2(STEPS) : 1;
  localparam integer SET_W = 2;
  localparam integer EVQ_W = 2;
  localparam integer RANK_COUNT_W = $clog2(N_FIT + 1);
  localparam integer TRACK_INDEX_W = $clog2(N_TRACK);
  localparam integer LAST = STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST[STEP_W-1:0];
  localparam [RANK_COUNT_W-1:0] TRACK_LIMIT = N_TRACK[RANK_COUNT_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire load;
  input wire [N_FIT-1:0] load_kept;
  input wire [N_FIT-1:0] load_sat;
  input wire [TRI_W-1:0] load_tri;
  input wire [SET_W-1:0] load_set;
  input wire [EVQ_W-1:0] load_event;
  output wire free;
  // order map writes
  output wire [LANES-1:0] map_we;
  output wire [SET_W-1:0] map_set;
  output wire [LANES*TRACK_INDEX_W-1:0] map_rank;
  output wire [LANES*ENTRY_W-1:0] map_entry;
  // selection result, in the last step
  output wire result_valid;
  output wire [EVQ_W-1:0] result_event;
  output wire [NCAND_W-1:0] result_n_tracks;
  output wire result_ovf;
  output wire result_sat;

  // STATE
  reg busy_reg;
  reg [STEP_W-1:0] step_reg;
  reg [SET_W-1:0] set_reg;
  reg [EVQ_W-1:0] event_reg;
  reg [N_FIT-1:0] kept_reg;
  reg [N_FIT-1:0] sat_reg;
  reg [TRI_W-1:0] tri_reg;
  reg sat_any_reg;

  wire last_step = step_reg == LAST_STEP;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else if (load) begin
      busy_reg <= 1'b1;
      step_reg <= {STEP_W{1'b0}};
    end else if (busy_reg) begin
      busy_reg <= !last_step;
      step_reg <= step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      set_reg   <= load_set;
      event_reg <= load_event;
      kept_reg  <= load_kept;
      sat_reg   <= load_sat;
      tri_reg   <= load_tri;
    end
  end

  // ORDER ROWS
  // Row i has bit j set when fit j sorts before fit i.
  wire [N_FIT-1:0] precedes[0:N_FIT-1];

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < N_FIT; gi = gi + 1) begin : g_row
      for (gj = 0; gj < N_FIT; gj = gj + 1) begin : g_col
        if (gj < gi) begin : g_lower
          assign precedes[gi][gj] = tri_reg[gi*(gi-1)/2+gj];
        end else if (gj > gi) begin : g_upper
          assign precedes[gi][gj] = !tri_reg[gj*(gj-1)/2+gi];
        end else begin : g_self
          assign precedes[gi][gj] = 1'b0;
        end
      end
    end
  endgenerate

  // RANK LANES
  wire [LANES-1:0] lane_sat;

  genvar gq;
  genvar gk;
  generate
    for (gq = 0; gq < LANES; gq = gq + 1) begin : g_lane
      wire [N_FIT-1:0] step_row[0:STEPS-1];
      wire [STEPS-1:0] step_kept;
      wire [STEPS-1:0] step_sat;
      wire [ENTRY_W-1:0] step_entry[0:STEPS-1];
      wire [N_FIT-1:0] row;
      wire kept;
      wire sat;
      wire [ENTRY_W-1:0] entry;
      wire [RANK_COUNT_W-1:0] rank;

      for (gk = 0; gk < STEPS; gk = gk + 1) begin : g_step
        localparam integer FIT = gk * LANES + gq;
        if (FIT < N_FIT) begin : g_fit
          assign step_row[gk]   = precedes[FIT];
          assign step_kept[gk]  = kept_reg[FIT];
          assign step_sat[gk]   = sat_reg[FIT];
          assign step_entry[gk] = FIT[ENTRY_W-1:0];
        end else begin : g_none
          assign step_row[gk]   = {N_FIT{1'b0}};
          assign step_kept[gk]  = 1'b0;
          assign step_sat[gk]   = 1'b0;
          assign step_entry[gk] = {ENTRY_W{1'b0}};
        end
      end

      assign row   = step_row[step_reg];
      assign kept  = step_kept[step_reg];
      assign sat   = step_sat[step_reg];
      assign entry = step_entry[step_reg];

      mtf_track_sel_popcount #(
          .WIDTH(N_FIT)
      ) u_rank_count (
          .bits (row & kept_reg),
          .count(rank)
      );

      assign map_we[gq] = busy_reg && kept && rank < TRACK_LIMIT;
      assign map_rank[gq*TRACK_INDEX_W+:TRACK_INDEX_W] = rank[TRACK_INDEX_W-1:0];
      assign map_entry[gq*ENTRY_W+:ENTRY_W] = entry;
      assign lane_sat[gq] = map_we[gq] && sat;
    end
  endgenerate

  // EVENT RESULT
  wire [RANK_COUNT_W-1:0] kept_count;
  wire [NCAND_W+RANK_COUNT_W-1:0] kept_wide = {{NCAND_W{1'b0}}, kept_count};
  wire unused_kept_high = |kept_wide[NCAND_W+RANK_COUNT_W-1:NCAND_W];

  mtf_track_sel_popcount #(
      .WIDTH(N_FIT)
  ) u_kept_count (
      .bits (kept_reg),
      .count(kept_count)
  );

  always @(posedge clk) begin
    if (load) begin
      sat_any_reg <= 1'b0;
    end else if (busy_reg) begin
      sat_any_reg <= sat_any_reg || |lane_sat;
    end
  end

  assign free = !busy_reg;
  assign map_set = set_reg;
  assign result_valid = busy_reg && last_step;
  assign result_event = event_reg;
  assign result_ovf = kept_count > TRACK_LIMIT;
  assign result_n_tracks = result_ovf ? N_TRACK[NCAND_W-1:0] : kept_wide[NCAND_W-1:0];
  assign result_sat = sat_any_reg || |lane_sat;

endmodule
