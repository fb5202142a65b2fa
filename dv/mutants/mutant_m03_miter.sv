// Miter of mtf_ht_array and the deliberate test bug M03, whose stages reset their page select to page 1.

module mutant_m03_miter (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_stub,
    s_fs_start,
    s_fs_tag,
    rd_en,
    rd_page,
    rd_pair
);

  `include "mtf_defs.vh"

  localparam integer N_COL_PAIR = N_COL / 2;
  localparam integer PAIR_W = COL_W - 1;
  localparam integer COLUMN_W = N_LANE * N_BIN;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_fs_valid;
  input logic [N_LANE*FSTUB_W-1:0] s_fs_stub;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic rd_en;
  input logic rd_page;
  input logic [PAIR_W-1:0] rd_pair;

  logic [COLUMN_W-1:0] product_rd_lower;
  logic [COLUMN_W-1:0] product_rd_upper;
  logic product_evt_start;
  logic [TAG_W-1:0] product_evt_tag;
  logic product_evt_page;
  logic [COLUMN_W-1:0] mutant_rd_lower;
  logic [COLUMN_W-1:0] mutant_rd_upper;
  logic mutant_evt_start;
  logic [TAG_W-1:0] mutant_evt_tag;
  logic mutant_evt_page;

  // BOTH COPIES
  mtf_ht_array product (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_fs_valid (s_fs_valid),
      .s_fs_stub  (s_fs_stub),
      .s_fs_start (s_fs_start),
      .s_fs_tag   (s_fs_tag),
      .rd_en      (rd_en),
      .rd_page    (rd_page),
      .rd_pair    (rd_pair),
      .rd_lower   (product_rd_lower),
      .rd_upper   (product_rd_upper),
      .m_evt_start(product_evt_start),
      .m_evt_tag  (product_evt_tag),
      .m_evt_page (product_evt_page)
  );

  mtf_ht_array_gate mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_fs_valid (s_fs_valid),
      .s_fs_stub  (s_fs_stub),
      .s_fs_start (s_fs_start),
      .s_fs_tag   (s_fs_tag),
      .rd_en      (rd_en),
      .rd_page    (rd_page),
      .rd_pair    (rd_pair),
      .rd_lower   (mutant_rd_lower),
      .rd_upper   (mutant_rd_upper),
      .m_evt_start(mutant_evt_start),
      .m_evt_tag  (mutant_evt_tag),
      .m_evt_page (mutant_evt_page)
  );

  // RESET
  // The first cycle is a reset, as the product requires. After it rst_n is free.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (!rst_n);

  // OUTPUTS
  always_comb begin
    assert (product_rd_lower == mutant_rd_lower);
    assert (product_rd_upper == mutant_rd_upper);
    assert (product_evt_start == mutant_evt_start);
    assert (product_evt_tag == mutant_evt_tag);
    assert (product_evt_page == mutant_evt_page);
  end

  // INPUT REGISTER
  // Both copies start from one arbitrary state. Every register is assumed equal in the first
  // cycle and asserted in every later one, apart from the page selects below.
  logic input_equal;

  assign input_equal = product.in_start_reg == mutant.in_start_reg &&
      product.in_tag_reg == mutant.in_tag_reg && product.page_reg == mutant.page_reg &&
      product.in_active_reg == mutant.in_active_reg && product.in_phi_reg == mutant.in_phi_reg &&
      product.in_inc_reg == mutant.in_inc_reg && product.in_col_lo_reg == mutant.in_col_lo_reg &&
      product.in_col_hi_reg == mutant.in_col_hi_reg;

  always_comb begin
    if (init_reg) begin
      assume (input_equal);
    end else begin
      assert (input_equal);
    end
  end

  // STAGES
  // A page select may differ only while its stage carries no event marker and no active lane,
  // because then neither page of the stage changes. The reset leaves every stage so, and the
  // difference moves outward with the empty stage until the page of the first event arrives.
  for (genvar stage = 0; stage < N_COL_PAIR; stage++) begin : g_stage
    logic control_equal;
    logic page_equal;
    logic idle;
    logic data_equal;
    logic carry_equal;
    logic cells_equal;

    assign control_equal = product.gen_stage[stage].start_reg ==
        mutant.gen_stage[stage].start_reg && product.gen_stage[stage].active_reg ==
        mutant.gen_stage[stage].active_reg && product.gen_stage[stage].read_page0_reg ==
        mutant.gen_stage[stage].read_page0_reg && product.gen_stage[stage].read_page1_reg ==
        mutant.gen_stage[stage].read_page1_reg;
    assign page_equal = product.gen_stage[stage].page_sel_reg ==
        mutant.gen_stage[stage].page_sel_reg;
    assign idle = !product.gen_stage[stage].start_reg && product.gen_stage[stage].active_reg == '0;
    assign data_equal = product.gen_stage[stage].lower_inner_reg ==
        mutant.gen_stage[stage].lower_inner_reg && product.gen_stage[stage].upper_inner_reg ==
        mutant.gen_stage[stage].upper_inner_reg && product.gen_stage[stage].col_lo_reg ==
        mutant.gen_stage[stage].col_lo_reg && product.gen_stage[stage].col_hi_reg ==
        mutant.gen_stage[stage].col_hi_reg;
    assign cells_equal = product.gen_stage[stage].gen_page[0].lower_reg ==
        mutant.gen_stage[stage].gen_page[0].lower_reg &&
        product.gen_stage[stage].gen_page[0].upper_reg ==
        mutant.gen_stage[stage].gen_page[0].upper_reg &&
        product.gen_stage[stage].gen_page[1].lower_reg ==
        mutant.gen_stage[stage].gen_page[1].lower_reg &&
        product.gen_stage[stage].gen_page[1].upper_reg ==
        mutant.gen_stage[stage].gen_page[1].upper_reg;

    if (stage < N_COL_PAIR - 1) begin : g_carry
      assign carry_equal = product.gen_stage[stage].gen_carry.lower_edge_reg ==
          mutant.gen_stage[stage].gen_carry.lower_edge_reg &&
          product.gen_stage[stage].gen_carry.upper_edge_reg ==
          mutant.gen_stage[stage].gen_carry.upper_edge_reg &&
          product.gen_stage[stage].gen_carry.inc_reg == mutant.gen_stage[stage].gen_carry.inc_reg;
    end else begin : g_carry
      assign carry_equal = product.gen_stage[stage].gen_carry.lower_bin_reg ==
          mutant.gen_stage[stage].gen_carry.lower_bin_reg &&
          product.gen_stage[stage].gen_carry.upper_bin_reg ==
          mutant.gen_stage[stage].gen_carry.upper_bin_reg;
    end

    always_comb
      if (init_reg) begin
        assume (control_equal && page_equal && data_equal && carry_equal && cells_equal);
      end else begin
        assert (control_equal);
        assert (page_equal || idle);
        assert (data_equal);
        assert (carry_equal);
        assert (cells_equal);
      end
  end

  // VACUITY
  // A stage whose page selects differ after a reset, then the first event after that reset
  // voting into the last stage of both copies.
  localparam integer LAST = N_COL_PAIR - 1;

  logic differed_reg = 1'b0;

  always_ff @(posedge clk)
    if (!rst_n) differed_reg <= 1'b0;
    else if (!g_stage[LAST].page_equal) differed_reg <= 1'b1;

  always_comb cover (!init_reg && rst_n && !g_stage[LAST].page_equal);

  always_comb
    cover (differed_reg && product.gen_stage[LAST].start_reg &&
        |product.gen_stage[LAST].lower_vote && mutant.gen_stage[LAST].page_sel_reg);

  always_comb cover (differed_reg && |product_rd_upper);

endmodule
