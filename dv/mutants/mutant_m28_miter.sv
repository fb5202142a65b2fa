// Miter of mtf_track_sel_cmp and the deliberate test bug M28, whose layer counts start at 7.

module mutant_m28_miter (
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
`ifdef M28_OFFSET
  localparam [NL_W-1:0] OFFSET = `M28_OFFSET;
`else
  localparam [NL_W-1:0] OFFSET = {NL_W{1'b1}};  // first layer sum of the mutant, 7
`endif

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

  logic product_done;
  logic [NFIT_W-1:0] product_done_count;
  logic [N_FIT-1:0] product_done_kept;
  logic [N_FIT-1:0] product_done_sat;
  logic [TRI_W-1:0] product_done_tri;
  logic [N_COMB-1:0] product_wr_valid;
  logic [N_COMB*ENTRY_W-1:0] product_wr_entry;
  logic [N_COMB*RES_W-1:0] product_wr_data;
  logic mutant_done;
  logic [NFIT_W-1:0] mutant_done_count;
  logic [N_FIT-1:0] mutant_done_kept;
  logic [N_FIT-1:0] mutant_done_sat;
  logic [TRI_W-1:0] mutant_done_tri;
  logic [N_COMB-1:0] mutant_wr_valid;
  logic [N_COMB*ENTRY_W-1:0] mutant_wr_entry;
  logic [N_COMB*RES_W-1:0] mutant_wr_data;

  // BOTH COPIES
  mtf_track_sel_cmp product (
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
      .done        (product_done),
      .done_count  (product_done_count),
      .done_kept   (product_done_kept),
      .done_sat    (product_done_sat),
      .done_tri    (product_done_tri),
      .wr_valid    (product_wr_valid),
      .wr_entry    (product_wr_entry),
      .wr_data     (product_wr_data)
  );

  mtf_track_sel_cmp_gate mutant (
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
      .done        (mutant_done),
      .done_count  (mutant_done_count),
      .done_kept   (mutant_done_kept),
      .done_sat    (mutant_done_sat),
      .done_tri    (mutant_done_tri),
      .wr_valid    (mutant_wr_valid),
      .wr_entry    (mutant_wr_entry),
      .wr_data     (mutant_wr_data)
  );

  function automatic [NL_W-1:0] layers(input logic [N_LAYER-1:0] mask);
    layers = '0;
    for (int layer = 0; layer < N_LAYER; layer++) layers = layers + NL_W'(mask[layer]);
  endfunction

  // RESET
  // The first cycle is a reset, as the product requires. After it rst_n is free.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (!rst_n);

  // OUTPUTS
  logic outputs_equal;

  assign outputs_equal = product_done == mutant_done &&
      product_done_count == mutant_done_count && product_done_kept == mutant_done_kept &&
      product_done_sat == mutant_done_sat && product_done_tri == mutant_done_tri &&
      product_wr_valid == mutant_wr_valid && product_wr_entry == mutant_wr_entry &&
      product_wr_data == mutant_wr_data;

  always_comb assert (outputs_equal);

  // KEY STAGE
  // Both copies power up in one arbitrary state, so every register is assumed equal in the
  // first cycle. Every register but the counts and the removal flags is asserted equal in
  // every cycle, and not only after the reset, so that the solver can substitute them.
  logic key_equal;

  assign key_equal = product.k_valid_reg == mutant.k_valid_reg &&
      product.k_pass_reg == mutant.k_pass_reg && product.k_own_reg == mutant.k_own_reg &&
      product.count_reg == mutant.count_reg;

  always_comb begin
    if (init_reg) assume (key_equal);
    assert (key_equal);
  end

  // After the reset the count of each copy is the layers of its own mask plus the first
  // layer sum of that copy.
  for (genvar slot = 0; slot < N_COMB; slot++) begin : g_slot
    logic equal;
    logic [NL_W-1:0] product_layers;
    logic [NL_W-1:0] mutant_layers;
    logic counts;

    assign equal = product.k_tag_reg[slot] == mutant.k_tag_reg[slot] &&
        product.k_data_reg[slot] == mutant.k_data_reg[slot] &&
        product.k_aqpt_reg[slot] == mutant.k_aqpt_reg[slot] &&
        product.k_chi_reg[slot] == mutant.k_chi_reg[slot];
    assign product_layers = layers(product.k_data_reg[slot][TRK_MASK_LSB+:N_LAYER]);
    assign mutant_layers = layers(mutant.k_data_reg[slot][TRK_MASK_LSB+:N_LAYER]);
    assign counts = product.k_nl_reg[slot] == product_layers &&
        mutant.k_nl_reg[slot] == mutant_layers + OFFSET;

    always_comb begin
      if (init_reg) assume (equal);
      assert (equal);
    end

    always_comb
      if (init_reg) begin
        assume (product.k_nl_reg[slot] == mutant.k_nl_reg[slot]);
      end else begin
        assert (counts);
      end
  end

  // STORED ENTRIES
  // An entry at or above the event's count is written before it is read, so its count and
  // removal flag may differ. The reset cycle may set such a flag from counts that do not
  // match their masks.
  logic flags_equal;

  assign flags_equal = product.e_pass_reg == mutant.e_pass_reg &&
      product.e_own_reg == mutant.e_own_reg && product.e_sat_reg == mutant.e_sat_reg &&
      product.tri_reg == mutant.tri_reg;

  always_comb begin
    if (init_reg) assume (flags_equal);
    assert (flags_equal);
  end

  always_comb if (init_reg) assume (product.e_removed_reg == mutant.e_removed_reg);

  for (genvar entry = 0; entry < N_FIT; entry++) begin : g_entry
    logic equal;
    logic [NL_W-1:0] product_layers;
    logic [NL_W-1:0] mutant_layers;
    logic counts;

    assign equal = product.e_aqpt_reg[entry] == mutant.e_aqpt_reg[entry] &&
        product.e_chi_reg[entry] == mutant.e_chi_reg[entry] &&
        product.e_id_reg[entry] == mutant.e_id_reg[entry] &&
        product.e_mask_reg[entry] == mutant.e_mask_reg[entry] &&
        product.e_refs_reg[entry] == mutant.e_refs_reg[entry];
    assign product_layers = layers(product.e_mask_reg[entry]);
    assign mutant_layers = layers(mutant.e_mask_reg[entry]);
    assign counts = product.e_nl_reg[entry] == product_layers &&
        mutant.e_nl_reg[entry] == mutant_layers + OFFSET &&
        product.e_removed_reg[entry] == mutant.e_removed_reg[entry];

    always_comb begin
      if (init_reg) assume (equal);
      assert (equal);
    end

    always_comb
      if (init_reg) begin
        assume (product.e_nl_reg[entry] == mutant.e_nl_reg[entry]);
      end else if (entry < product.count_reg) begin
        assert (counts);
      end
  end

`ifdef M28_OFFSET
  // A first layer sum of 2 wraps the count of six layers to 0, so the outputs must differ.
  always_comb cover (!init_reg && !outputs_equal);
`else
  // VACUITY
  // A new fit removed by a stored duplicate with more layers, a decision between the two
  // slots on their counts, and an event whose kept flags lose a fit to a duplicate.
  logic [N_FIT-1:0] count_wins;

  for (genvar entry = 0; entry < N_FIT; entry++) begin : g_wins
    assign count_wins[entry] = product.e_nl_reg[entry] > product.k_nl_reg[0];
  end

  always_comb cover (!init_reg && product.in_ev0 && |(product.dup0 & count_wins));

  always_comb
    cover (!init_reg && product.pair_ev && product.pair_dup &&
        product.k_nl_reg[0] != product.k_nl_reg[1]);

  always_comb
    cover (!init_reg && product_done && |(product.removed_ev & product.pass_ev & product.own_ev &
        ~({N_FIT{1'b1}} << product_done_count)));
`endif

endmodule
