// One candidate of the stub collector: its record, its stub matches and its layer lists.

module mtf_stub_collect_cand (
    clk,
    rst_n,
    load,
    load_active,
    load_record,
    rp_valid,
    rp_phi,
    rp_col_lo,
    rp_col_hi,
    rp_win_valid,
    append_start,
    append_stub,
    col,
    bin,
    layer_count,
    nstub,
    list,
    refused,
    list_full
);

  `include "mtf_defs.vh"

  localparam integer LAYER_COUNT_W = CR_WIN_LSB - CR_COUNT_LSB;
  localparam integer LIST_COUNT_W = NLIST_W / N_LAYER;
  localparam integer EXCESS_W = LIST_COUNT_W + 1;
  localparam integer REFUSED_W = $clog2(N_LANE + 1);  // per cycle, all layers
  localparam integer FINE_SHIFT = 4;  // windows are in 1/16 phi LSB
  localparam integer LIST_LAST = N_LIST - 1;
  localparam [EXCESS_W-1:0] LIST_MAX = N_LIST[EXCESS_W-1:0];
  localparam [LIST_COUNT_W-1:0] COUNT_FULL = N_LIST[LIST_COUNT_W-1:0];
  localparam [LIST_COUNT_W-1:0] COUNT_LAST = LIST_LAST[LIST_COUNT_W-1:0];
  localparam [REFUSED_W-1:0] REFUSED_ONE = 1;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire load;  // ranked records arrive
  input wire load_active;  // rank below the candidate count
  input wire [CREC_W-1:0] load_record;
  input wire [N_LANE-1:0] rp_valid;  // replayed slot, compared in this cycle
  input wire [N_LANE*PHI_W-1:0] rp_phi;
  input wire [N_LANE*COL_W-1:0] rp_col_lo;
  input wire [N_LANE*COL_W-1:0] rp_col_hi;
  input wire [N_LANE-1:0] rp_win_valid;
  input wire append_start;  // slot 0 reaches the lists
  input wire [N_LANE*LSTUB_W-1:0] append_stub;
  output wire [COL_W-1:0] col;
  output wire [BIN_W-1:0] bin;
  output wire [LAYER_COUNT_W-1:0] layer_count;
  output wire [NLIST_W-1:0] nstub;
  output wire [LIST_W-1:0] list;  // entries past the count are stale
  output wire [REFUSED_W-1:0] refused;  // refused in the previous cycle
  output wire list_full;  // a match was refused since slot 0

  // CANDIDATE RECORD
  reg [CREC_W-1:0] record_reg;
  reg active_reg;

  always @(posedge clk) begin
    if (load) begin
      record_reg <= load_record;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (load) begin
      active_reg <= load_active;
    end
  end

  assign col = record_reg[CR_COL_LSB+:COL_W];
  assign bin = record_reg[CR_BIN_LSB+:BIN_W];
  assign layer_count = record_reg[CR_COUNT_LSB+:LAYER_COUNT_W];

  // WINDOW COMPARE
  reg  [N_LANE-1:0] match_reg;
  wire [N_LANE-1:0] match_next;

  genvar lane;
  generate
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin : g_lane
      wire signed [WIN_W-1:0] window_lo;
      wire signed [WIN_W-1:0] window_hi;
      wire [PHI_W-1:0] phi;
      wire signed [WIN_W-1:0] phi_fine;
      wire [COL_W-1:0] col_lo;
      wire [COL_W-1:0] col_hi;
      wire phi_in;
      wire col_in;

      assign window_lo = record_reg[CR_WIN_LSB+(2*(lane/LANES_PER_LAYER))*WIN_W+:WIN_W];
      assign window_hi = record_reg[CR_WIN_LSB+(2*(lane/LANES_PER_LAYER)+1)*WIN_W+:WIN_W];
      assign phi = rp_phi[lane*PHI_W+:PHI_W];
      assign phi_fine = {{(WIN_W - PHI_W - FINE_SHIFT) {phi[PHI_W-1]}}, phi, {FINE_SHIFT{1'b0}}};
      assign col_lo = rp_col_lo[lane*COL_W+:COL_W];
      assign col_hi = rp_col_hi[lane*COL_W+:COL_W];

      assign phi_in = (window_lo <= phi_fine) && (phi_fine <= window_hi);
      assign col_in = rp_win_valid[lane] && (col_lo <= col) && (col <= col_hi);
      assign match_next[lane] = active_reg && rp_valid[lane] && phi_in && col_in;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg <= {N_LANE{1'b0}};
    end else begin
      match_reg <= match_next;
    end
  end

  // LIST APPEND
  // Each layer takes its even lane first, then its odd lane, so at most two
  // stubs enter a list per slot. With one lane per layer the odd lane is
  // never matched.
  wire [N_LAYER*REFUSED_W-1:0] layer_refused;
  wire [N_LAYER-1:0] layer_full;

  genvar layer;
  genvar entry;
  generate
    for (layer = 0; layer < N_LAYER; layer = layer + 1) begin : g_layer
      reg [LIST_COUNT_W-1:0] count_reg;
      wire [LIST_COUNT_W-1:0] base;
      wire [EXCESS_W-1:0] total;
      wire even_match;
      wire odd_match;
      wire [REFUSED_W-1:0] even_count;
      wire [REFUSED_W-1:0] odd_count;
      wire [LSTUB_W-1:0] even_stub;
      wire [LSTUB_W-1:0] odd_stub;

      localparam integer EVEN_LANE = LANES_PER_LAYER * layer;
      localparam integer ODD_LANE = EVEN_LANE + LANES_PER_LAYER - 1;

      assign even_match = match_reg[EVEN_LANE];
      assign odd_match = (LANES_PER_LAYER > 1) && match_reg[ODD_LANE];
      assign even_stub = append_stub[EVEN_LANE*LSTUB_W+:LSTUB_W];
      assign odd_stub = append_stub[ODD_LANE*LSTUB_W+:LSTUB_W];
      assign base = append_start ? {LIST_COUNT_W{1'b0}} : count_reg;
      assign total = base + even_match + odd_match;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {LIST_COUNT_W{1'b0}};
        end else if (layer_full[layer]) begin
          count_reg <= COUNT_FULL;
        end else begin
          count_reg <= total[LIST_COUNT_W-1:0];
        end
      end

      assign layer_full[layer] = total > LIST_MAX;
      assign even_count = {{(REFUSED_W - 1) {1'b0}}, even_match};
      assign odd_count = {{(REFUSED_W - 1) {1'b0}}, odd_match};
      assign layer_refused[layer*REFUSED_W+:REFUSED_W] =
          (base == COUNT_FULL) ? even_count + odd_count :
          (base == COUNT_LAST) && even_match && odd_match ? REFUSED_ONE : {REFUSED_W{1'b0}};
      assign nstub[layer*LIST_COUNT_W+:LIST_COUNT_W] = count_reg;

      for (entry = 0; entry < N_LIST; entry = entry + 1) begin : g_entry
        reg [LSTUB_W-1:0] stub_reg;
        wire take_even;
        wire take_odd;

        assign take_even = even_match && (base == entry);
        assign take_odd  = odd_match && (base + even_match == entry);

        always @(posedge clk) begin
          if (take_even) begin
            stub_reg <= even_stub;
          end else if (take_odd) begin
            stub_reg <= odd_stub;
          end
        end

        assign list[(layer*N_LIST+entry)*LSTUB_W+:LSTUB_W] = stub_reg;
      end
    end
  endgenerate

  // REFUSED MATCHES
  reg [REFUSED_W-1:0] refused_reg;
  reg [REFUSED_W-1:0] refused_next;
  reg list_full_reg;
  integer index;

  always @(*) begin
    refused_next = {REFUSED_W{1'b0}};
    for (index = 0; index < N_LAYER; index = index + 1) begin
      refused_next = refused_next + layer_refused[index*REFUSED_W+:REFUSED_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      refused_reg   <= {REFUSED_W{1'b0}};
      list_full_reg <= 1'b0;
    end else begin
      refused_reg   <= refused_next;
      list_full_reg <= (list_full_reg && !append_start) || (|layer_full);
    end
  end

  assign refused   = refused_reg;
  assign list_full = list_full_reg;

endmodule
