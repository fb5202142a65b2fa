// Layer counts of the deliberate test bug M28 against the masks they are counted from.

module mutant_m28_counts_prop (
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
    rank_free
);

  `include "mtf_defs.vh"

  localparam integer ENTRY_W = $clog2(N_FIT);
  localparam integer TRI_W = N_FIT * (N_FIT - 1) / 2;
  localparam integer NL_W = $clog2(N_LAYER + 1);
  localparam [NL_W-1:0] LEAST = 3;  // smallest count of a fit with four shared stubs, one less

  input logic clk;
  input logic rst_n;
  input logic [N_COMB-1:0] s_res_valid;
  input logic [N_COMB*RES_W-1:0] s_res_data;
  input logic [N_COMB*TAG_W-1:0] s_res_tag;
  input logic [CHI2_CUT_W-1:0] cfg_chi2_cut;
  input logic ev_valid;
  input logic [TAG_W-1:0] ev_tag;
  input logic [NFIT_W-1:0] ev_nfit;
  input logic ev_force;
  input logic rank_free;

  logic done;
  logic [NFIT_W-1:0] done_count;
  logic [N_FIT-1:0] done_kept;
  logic [N_FIT-1:0] done_sat;
  logic [TRI_W-1:0] done_tri;
  logic [N_COMB-1:0] wr_valid;
  logic [N_COMB*ENTRY_W-1:0] wr_entry;
  logic [N_COMB*RES_W-1:0] wr_data;

  mtf_track_sel_cmp_gate gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_res_valid (s_res_valid),
      .s_res_data  (s_res_data),
      .s_res_tag   (s_res_tag),
      .cfg_chi2_cut(cfg_chi2_cut),
      .ev_valid    (ev_valid),
      .ev_tag      (ev_tag),
      .ev_nfit     (ev_nfit),
      .ev_force    (ev_force),
      .rank_free   (rank_free),
      .done        (done),
      .done_count  (done_count),
      .done_kept   (done_kept),
      .done_sat    (done_sat),
      .done_tri    (done_tri),
      .wr_valid    (wr_valid),
      .wr_entry    (wr_entry),
      .wr_data     (wr_data)
  );

  function automatic [NL_W-1:0] layers(input logic [N_LAYER-1:0] mask);
    layers = '0;
    for (int layer = 0; layer < N_LAYER; layer++) layers = layers + NL_W'(mask[layer]);
  endfunction

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb assume (rst_n == !init_reg);

  // COUNTS
  // A count is the layers of its mask less one, modulo 8, in both slots and
  // in every entry below the event's count.
  for (genvar slot = 0; slot < N_COMB; slot++) begin : g_slot
    always_comb
      if (!init_reg)
        assert (gate.k_nl_reg[slot] ==
            layers(gate.k_data_reg[slot][TRK_MASK_LSB+:N_LAYER]) + {NL_W{1'b1}});
  end

  for (genvar entry = 0; entry < N_FIT; entry++) begin : g_entry
    always_comb
      if (!init_reg && entry < gate.count_reg)
        assert (gate.e_nl_reg[entry] == layers(gate.e_mask_reg[entry]) + {NL_W{1'b1}});

    // Every count that decides between duplicates is at least LEAST, so it
    // has not wrapped.
    always_comb
      if (!init_reg && gate.dup0[entry])
        assert (gate.k_nl_reg[0] >= LEAST && gate.e_nl_reg[entry] >= LEAST);

    always_comb
      if (!init_reg && gate.dup1[entry])
        assert (gate.k_nl_reg[1] >= LEAST && gate.e_nl_reg[entry] >= LEAST);
  end

  always_comb
    if (!init_reg && gate.pair_dup) assert (gate.k_nl_reg[0] >= LEAST && gate.k_nl_reg[1] >= LEAST);

  // VACUITY
  always_comb cover (!init_reg && gate.in_ev0 && |gate.dup0);

  always_comb cover (!init_reg && gate.in_ev0 && gate.in_ev1 && gate.pair_dup);

endmodule
