// Pairwise duplicate and order comparison of each arriving fit against the fits of its event.

module mtf_track_sel_cmp (
    clk,
    rst_n,
    s_res_valid,
    s_res_data,
    s_res_tag,
    cfg_chi2_cut,
    ev_valid,
    ev_tag,
    ev_nfit,
    ev_force,
    rank_free,
    done,
    done_count,
    done_kept,
    done_sat,
    done_tri,
    wr_valid,
    wr_entry,
    wr_data
);

  `include "mtf_defs.vh"

  localparam integer ENTRY_W = $clog2(N_FIT);
  localparam integer TRI_W = N_FIT * (N_FIT - 1) / 2;
  localparam integer CHI_SUM_W = CHI2_W + 1;
  localparam integer NL_W = $clog2(N_LAYER + 1);
  localparam integer REFS_W = N_LAYER * TRK_REF_W;
  localparam integer DUP_SHARED = 4;  // shared stubs that make two fits duplicates
  localparam integer OWN_LIMIT = (SECTOR_BINS / 2) << PHI_BIN_SHIFT;
  localparam integer OWN_NEG = -OWN_LIMIT;
  // Owned phi0 range [OWN_LO, OWN_HI)
  localparam signed [TRK_PHI0_W-1:0] OWN_HI = OWN_LIMIT[TRK_PHI0_W-1:0];
  localparam signed [TRK_PHI0_W-1:0] OWN_LO = OWN_NEG[TRK_PHI0_W-1:0];
  localparam [NFIT_W-1:0] FIT_LIMIT = N_FIT[NFIT_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [N_COMB-1:0] s_res_valid;
  input wire [N_COMB*RES_W-1:0] s_res_data;
  input wire [N_COMB*TAG_W-1:0] s_res_tag;
  input wire [CHI2_CUT_W-1:0] cfg_chi2_cut;
  // collecting event
  input wire ev_valid;
  input wire [TAG_W-1:0] ev_tag;
  input wire [NFIT_W-1:0] ev_nfit;
  input wire ev_force;
  input wire rank_free;
  // complete event to ranking
  output wire done;
  output wire [NFIT_W-1:0] done_count;
  output wire [N_FIT-1:0] done_kept;
  output wire [N_FIT-1:0] done_sat;
  output wire [TRI_W-1:0] done_tri;
  // track set writes
  output wire [N_COMB-1:0] wr_valid;
  output wire [N_COMB*ENTRY_W-1:0] wr_entry;
  output wire [N_COMB*RES_W-1:0] wr_data;

  // KEY FUNCTIONS
  function shared_dup;
    input [N_LAYER-1:0] mask_a;
    input [REFS_W-1:0] refs_a;
    input [N_LAYER-1:0] mask_b;
    input [REFS_W-1:0] refs_b;
    integer l;
    integer shared;
    begin
      shared = 0;
      for (l = 0; l < N_LAYER; l = l + 1) begin
        if (mask_a[l] && mask_b[l] &&
            refs_a[l*TRK_REF_W+:TRK_REF_W] == refs_b[l*TRK_REF_W+:TRK_REF_W])
          shared = shared + 1;
      end
      shared_dup = shared >= DUP_SHARED;
    end
  endfunction

  // a removes b: more layers, then smaller chi-square sum, then smaller fit ID
  function dup_wins;
    input [NL_W-1:0] nl_a;
    input [CHI_SUM_W-1:0] chi_a;
    input [FIT_ID_W-1:0] id_a;
    input [NL_W-1:0] nl_b;
    input [CHI_SUM_W-1:0] chi_b;
    input [FIT_ID_W-1:0] id_b;
    begin
      dup_wins = (nl_a > nl_b) ||
          (nl_a == nl_b && (chi_a < chi_b || (chi_a == chi_b && id_a < id_b)));
    end
  endfunction

  // a is sent before b: smaller |QPT|, then smaller fit ID
  function sorts_before;
    input [TRK_QPT_W-1:0] aqpt_a;
    input [FIT_ID_W-1:0] id_a;
    input [TRK_QPT_W-1:0] aqpt_b;
    input [FIT_ID_W-1:0] id_b;
    begin
      sorts_before = (aqpt_a < aqpt_b) || (aqpt_a == aqpt_b && id_a < id_b);
    end
  endfunction

  // KEY STAGE
  reg [N_COMB-1:0] k_valid_reg;
  reg [TAG_W-1:0] k_tag_reg[0:N_COMB-1];
  reg [RES_W-1:0] k_data_reg[0:N_COMB-1];
  reg [TRK_QPT_W-1:0] k_aqpt_reg[0:N_COMB-1];
  reg [CHI_SUM_W-1:0] k_chi_reg[0:N_COMB-1];
  reg [NL_W-1:0] k_nl_reg[0:N_COMB-1];
  reg [N_COMB-1:0] k_pass_reg;
  reg [N_COMB-1:0] k_own_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      k_valid_reg <= {N_COMB{1'b0}};
    end else begin
      k_valid_reg <= s_res_valid;
    end
  end

  genvar gs;
  genvar gl;
  generate
    for (gs = 0; gs < N_COMB; gs = gs + 1) begin : g_in
      wire [TRK_QPT_W-1:0] qpt = s_res_data[gs*RES_W+TRK_QPT_LSB+:TRK_QPT_W];
      wire signed [TRK_PHI0_W-1:0] phi0 = s_res_data[gs*RES_W+TRK_PHI0_LSB+:TRK_PHI0_W];
      wire [CHI_SUM_W-1:0] chi = {1'b0, s_res_data[gs*RES_W+TRK_CHI2_RPHI_LSB+:CHI2_W]} +
          {1'b0, s_res_data[gs*RES_W+TRK_CHI2_RZ_LSB+:CHI2_W]};
      wire [NL_W-1:0] layer_sum[0:N_LAYER];

      assign layer_sum[0] = {NL_W{1'b0}};
      for (gl = 0; gl < N_LAYER; gl = gl + 1) begin : g_layer
        assign layer_sum[gl+1] = layer_sum[gl] +
            {{(NL_W - 1) {1'b0}}, s_res_data[gs*RES_W+TRK_MASK_LSB+gl]};
      end

      always @(posedge clk) begin
        k_tag_reg[gs]  <= s_res_tag[gs*TAG_W+:TAG_W];
        k_data_reg[gs] <= s_res_data[gs*RES_W+:RES_W];
        k_aqpt_reg[gs] <= qpt[TRK_QPT_W-1] ? (~qpt + 1'b1) : qpt;
        k_chi_reg[gs]  <= chi;
        k_nl_reg[gs]   <= layer_sum[N_LAYER];
        k_pass_reg[gs] <= chi <= cfg_chi2_cut;
        k_own_reg[gs]  <= (phi0 >= OWN_LO) && (phi0 < OWN_HI);
      end
    end
  endgenerate

  wire [ N_LAYER-1:0] k_mask[0:N_COMB-1];
  wire [  REFS_W-1:0] k_refs[0:N_COMB-1];
  wire [FIT_ID_W-1:0] k_id  [0:N_COMB-1];
  wire [  N_COMB-1:0] k_sat;

  generate
    for (gs = 0; gs < N_COMB; gs = gs + 1) begin : g_key
      assign k_mask[gs] = k_data_reg[gs][TRK_MASK_LSB+:N_LAYER];
      assign k_refs[gs] = k_data_reg[gs][TRK_REF_LSB+:REFS_W];
      assign k_id[gs]   = k_data_reg[gs][TRK_FIT_ID_LSB+:FIT_ID_W];
      assign k_sat[gs]  = k_data_reg[gs][TRK_SAT_BIT];
    end
  endgenerate

  // EVENT MEMBERSHIP
  // Fits are taken only for the event being collected. The start calendar of
  // mtf_kf never sends a fit of the next event before this one is done
  // (a_no_handoff_write in the bound checker), so there is no path for one.
  reg [NFIT_W-1:0] count_reg;

  wire [NFIT_W-1:0] count_one;
  wire [NFIT_W-1:0] count_after;
  wire in_ev0;
  wire in_ev1;
  wire complete;

  assign in_ev0 = k_valid_reg[0] && ev_valid && k_tag_reg[0] == ev_tag && count_reg < ev_nfit &&
      count_reg < FIT_LIMIT;
  assign count_one = count_reg + {{(NFIT_W - 1) {1'b0}}, in_ev0};
  assign in_ev1 = k_valid_reg[1] && ev_valid && k_tag_reg[1] == ev_tag && count_one < ev_nfit &&
      count_one < FIT_LIMIT;
  assign count_after = count_one + {{(NFIT_W - 1) {1'b0}}, in_ev1};
  assign complete = ev_valid && (count_after == ev_nfit || ev_force);
  assign done = complete && (count_after == {NFIT_W{1'b0}} || rank_free);

  // Entry targets
  wire [ENTRY_W-1:0] entry_ev0 = count_reg[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] entry_ev1 = count_one[ENTRY_W-1:0];

  // PAIR OF SLOTS
  wire pair_dup = k_pass_reg[0] && k_pass_reg[1] && shared_dup(
      k_mask[0], k_refs[0], k_mask[1], k_refs[1]
  );
  wire pair_win0 = dup_wins(k_nl_reg[0], k_chi_reg[0], k_id[0], k_nl_reg[1], k_chi_reg[1], k_id[1]);
  wire pair_less = sorts_before(k_aqpt_reg[0], k_id[0], k_aqpt_reg[1], k_id[1]);
  wire pair_ev = in_ev0 && in_ev1;

  // STORED ENTRIES
  reg [TRK_QPT_W-1:0] e_aqpt_reg[0:N_FIT-1];
  reg [CHI_SUM_W-1:0] e_chi_reg[0:N_FIT-1];
  reg [NL_W-1:0] e_nl_reg[0:N_FIT-1];
  reg [FIT_ID_W-1:0] e_id_reg[0:N_FIT-1];
  reg [N_LAYER-1:0] e_mask_reg[0:N_FIT-1];
  reg [REFS_W-1:0] e_refs_reg[0:N_FIT-1];
  reg [N_FIT-1:0] e_pass_reg;
  reg [N_FIT-1:0] e_own_reg;
  reg [N_FIT-1:0] e_sat_reg;
  reg [N_FIT-1:0] e_removed_reg;
  reg [TRI_W-1:0] tri_reg;  // entry j sorts before entry i, for j < i

  // COMPARE AGAINST STORED ENTRIES
  wire [N_FIT-1:0] stored;
  wire [N_FIT-1:0] dup0;
  wire [N_FIT-1:0] dup1;
  wire [N_FIT-1:0] win0;
  wire [N_FIT-1:0] win1;
  wire [N_FIT-2:0] less0;  // stored entry sorts before slot 0
  wire [N_FIT-2:0] less1;

  genvar gj;
  generate
    for (gj = 0; gj < N_FIT; gj = gj + 1) begin : g_cmp
      assign stored[gj] = gj < count_reg;
      assign dup0[gj] = stored[gj] && e_pass_reg[gj] && k_pass_reg[0] && shared_dup(
          e_mask_reg[gj], e_refs_reg[gj], k_mask[0], k_refs[0]
      );
      assign dup1[gj] = stored[gj] && e_pass_reg[gj] && k_pass_reg[1] && shared_dup(
          e_mask_reg[gj], e_refs_reg[gj], k_mask[1], k_refs[1]
      );
      assign win0[gj] = dup_wins(
          k_nl_reg[0], k_chi_reg[0], k_id[0], e_nl_reg[gj], e_chi_reg[gj], e_id_reg[gj]
      );
      assign win1[gj] = dup_wins(
          k_nl_reg[1], k_chi_reg[1], k_id[1], e_nl_reg[gj], e_chi_reg[gj], e_id_reg[gj]
      );
    end

    // The last entry never sorts against a later one
    for (gj = 0; gj < N_FIT - 1; gj = gj + 1) begin : g_less
      assign less0[gj] = sorts_before(e_aqpt_reg[gj], e_id_reg[gj], k_aqpt_reg[0], k_id[0]);
      assign less1[gj] = sorts_before(e_aqpt_reg[gj], e_id_reg[gj], k_aqpt_reg[1], k_id[1]);
    end
  endgenerate

  // A new fit is removed by a stored duplicate that wins, or by the other slot
  wire removed_new0 = (in_ev0 && |(dup0 & ~win0)) || (pair_ev && pair_dup && !pair_win0);
  wire removed_new1 = (in_ev1 && |(dup1 & ~win1)) || (pair_ev && pair_dup && pair_win0);

  // EVENT STATE AFTER THIS CYCLE
  wire [N_FIT-1:0] write_ev0;
  wire [N_FIT-1:0] write_ev1;
  wire [N_FIT-1:0] pass_ev;
  wire [N_FIT-1:0] own_ev;
  wire [N_FIT-1:0] sat_ev;
  wire [N_FIT-1:0] removed_ev;
  wire [TRI_W-1:0] tri_ev;

  genvar gi;
  genvar gc;
  generate
    for (gi = 0; gi < N_FIT; gi = gi + 1) begin : g_entry
      assign write_ev0[gi] = in_ev0 && entry_ev0 == gi;
      assign write_ev1[gi] = in_ev1 && entry_ev1 == gi;

      assign pass_ev[gi] = write_ev0[gi] ? k_pass_reg[0] : write_ev1[gi] ? k_pass_reg[1] :
          e_pass_reg[gi];
      assign own_ev[gi] = write_ev0[gi] ? k_own_reg[0] : write_ev1[gi] ? k_own_reg[1] :
          e_own_reg[gi];
      assign sat_ev[gi] = write_ev0[gi] ? k_sat[0] : write_ev1[gi] ? k_sat[1] : e_sat_reg[gi];
      assign removed_ev[gi] = write_ev0[gi] ? removed_new0 : write_ev1[gi] ? removed_new1 :
          e_removed_reg[gi] || (in_ev0 && dup0[gi] && win0[gi]) ||
          (in_ev1 && dup1[gi] && win1[gi]);
      assign done_kept[gi] = gi < count_after && pass_ev[gi] && own_ev[gi] && !removed_ev[gi];

      // Row gi of the order triangle
      for (gc = 0; gc < gi; gc = gc + 1) begin : g_tri
        assign tri_ev[gi*(gi-1)/2+gc] = write_ev0[gi] ? less0[gc] :
            write_ev1[gi] ? ((in_ev0 && entry_ev0 == gc) ? pair_less : less1[gc]) :
            tri_reg[gi*(gi-1)/2+gc];
      end
    end
  endgenerate

  assign done_count = count_after;
  assign done_sat   = sat_ev;
  assign done_tri   = tri_ev;

  // CONTEXT UPDATE
  // A finished event leaves its entries in place. The next one reads only
  // entries below its own count, which restarts at zero.
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {NFIT_W{1'b0}};
    end else if (done) begin
      count_reg <= {NFIT_W{1'b0}};
    end else begin
      count_reg <= count_after;
    end
  end

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < N_FIT; i = i + 1) begin
      if (write_ev0[i]) begin
        e_aqpt_reg[i] <= k_aqpt_reg[0];
        e_chi_reg[i]  <= k_chi_reg[0];
        e_nl_reg[i]   <= k_nl_reg[0];
        e_id_reg[i]   <= k_id[0];
        e_mask_reg[i] <= k_mask[0];
        e_refs_reg[i] <= k_refs[0];
      end else if (write_ev1[i]) begin
        e_aqpt_reg[i] <= k_aqpt_reg[1];
        e_chi_reg[i]  <= k_chi_reg[1];
        e_nl_reg[i]   <= k_nl_reg[1];
        e_id_reg[i]   <= k_id[1];
        e_mask_reg[i] <= k_mask[1];
        e_refs_reg[i] <= k_refs[1];
      end
    end
  end

  always @(posedge clk) begin
    e_pass_reg    <= pass_ev;
    e_own_reg     <= own_ev;
    e_sat_reg     <= sat_ev;
    e_removed_reg <= removed_ev;
    tri_reg       <= tri_ev;
  end

  // TRACK SET WRITES
  generate
    for (gs = 0; gs < N_COMB; gs = gs + 1) begin : g_write
      assign wr_valid[gs] = gs == 0 ? in_ev0 : in_ev1;
      assign wr_entry[gs*ENTRY_W+:ENTRY_W] = gs == 0 ? entry_ev0 : entry_ev1;
      assign wr_data[gs*RES_W+:RES_W] = k_data_reg[gs];
    end
  endgenerate

endmodule
