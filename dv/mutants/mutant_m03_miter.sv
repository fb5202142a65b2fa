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

  parameter integer PART = -1;  // -1 proves every part in one task

  localparam integer N_COL_PAIR = N_COL / 2;
  localparam integer PAIR_W = COL_W - 1;
  localparam integer COLUMN_W = N_LANE * N_BIN;

  // PARTS
  // A split proof proves one part a task and assumes the part that feeds it, whose registers
  // the task cuts to free values. Part 0 is the input register, part k + 1 stage k, and the
  // last part the outputs, which assume every other part. No part assumes a later one.
  localparam integer INPUT_PART = 0;
  localparam integer OUTPUT_PART = N_COL_PAIR + 1;
  localparam bit INPUT_PROVEN = PART < 0 || PART == INPUT_PART;
  localparam bit INPUT_ASSUMED = PART == INPUT_PART + 1 || PART == OUTPUT_PART;
  localparam bit OUTPUT_PROVEN = PART < 0 || PART == OUTPUT_PART;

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
  always_comb
    if (OUTPUT_PROVEN) begin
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

  always_comb
    if (init_reg) begin
      if (INPUT_PROVEN || INPUT_ASSUMED) assume (input_equal);
    end else if (INPUT_PROVEN) begin
      assert (input_equal);
    end else if (INPUT_ASSUMED) begin
      assume (input_equal);
    end

  // STAGES
  // A page select may differ only while its stage carries no event marker and no active lane,
  // because then neither page of the stage changes. The reset leaves every stage so, and the
  // difference moves outward with the empty stage until the page of the first event arrives.
  for (genvar stage = 0; stage < N_COL_PAIR; stage++) begin : g_stage
    localparam integer STAGE_PART = stage + 1;
    localparam bit PROVEN = PART < 0 || PART == STAGE_PART;
    localparam bit ASSUMED = PART == STAGE_PART + 1 || PART == OUTPUT_PART;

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
        if (PROVEN || ASSUMED)
          assume (control_equal && page_equal && data_equal && carry_equal && cells_equal);
      end else if (PROVEN) begin
        assert (control_equal);
        assert (page_equal || idle);
        assert (data_equal);
        assert (carry_equal);
        assert (cells_equal);
      end else if (ASSUMED) begin
        assume (control_equal && (page_equal || idle) && data_equal && carry_equal && cells_equal);
      end
  end

  // VACUITY
  // A stage whose page selects differ after a reset, then the first event after that reset
  // voting into that stage of both copies, and a read of set cells. The stage is the proven
  // one in a stage part and the last one otherwise.
  localparam integer LAST = N_COL_PAIR - 1;
  localparam integer WATCHED = PART > INPUT_PART && PART < OUTPUT_PART ? PART - 1 : LAST;

  logic differed_reg = 1'b0;

  always_ff @(posedge clk)
    if (!rst_n) differed_reg <= 1'b0;
    else if (!g_stage[WATCHED].page_equal) differed_reg <= 1'b1;

  always_comb cover (!init_reg && rst_n && !g_stage[WATCHED].page_equal);

  always_comb
    cover (differed_reg && product.gen_stage[WATCHED].start_reg &&
        |product.gen_stage[WATCHED].lower_vote && mutant.gen_stage[WATCHED].page_sel_reg);

  // A stage part leaves out the read multiplexer, so its cover reads the stage alone.
  if (OUTPUT_PROVEN) begin : g_read_cover
    always_comb cover (differed_reg && |product_rd_upper);
  end else begin : g_read_cover
    always_comb
      cover (differed_reg && |product.stage_rd_upper[WATCHED*COLUMN_W+:COLUMN_W]);
  end

endmodule
