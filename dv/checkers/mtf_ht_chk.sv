// Bound assertions for the Hough unit: schedule, page clearing, reads, store order and output.

module mtf_ht_chk (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_start,
    s_fs_tag,
    s_good_valid,
    s_good_tag,
    m_cand_valid,
    m_cand_tag,
    m_cand_count,
    m_cand_ovf
);

  `include "mtf_defs.vh"

`ifdef MTF_WIDE
  localparam integer STAGE_PAIRS = 2;  // column pairs per wave stage and read
`else
  localparam integer STAGE_PAIRS = 1;
`endif
  localparam integer N_COL_PAIR = N_COL / 2;
  localparam integer N_STAGE = N_COL_PAIR / STAGE_PAIRS;
  localparam integer COLUMN_W = N_LANE * N_BIN;
  localparam integer STAGE_W = STAGE_PAIRS * COLUMN_W;
  localparam integer N_SRC = STAGE_PAIRS * N_BIN;
  localparam integer CELL_COUNT_W = CR_WIN_LSB - CR_COUNT_LSB;
  localparam integer ITEM_W = CR_WIN_LSB;
  localparam integer KEY_W = CELL_COUNT_W + COL_W + BIN_W;
  localparam integer READ_START = T_STUB_CLOSE + 3;  // pair 0 read, requested a cycle earlier
  localparam integer HIST = T_CAND_READY + 1;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_fs_valid;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic s_good_valid;
  input logic [TAG_W-1:0] s_good_tag;
  input logic m_cand_valid;
  input logic [TAG_W-1:0] m_cand_tag;
  input logic [NCAND_W-1:0] m_cand_count;
  input logic m_cand_ovf;

  // EVENT HISTORY
  // Starts and tags of the last HIST cycles, cleared by reset because an event in flight
  // at a reset never reaches the output.
  logic [HIST-1:0] start_hist;
  logic [TAG_W-1:0] tag_hist[HIST];
  int since_start;
  logic started;
  logic [TAG_W-1:0] last_tag;
  logic last_tag_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_hist <= '0;
      since_start <= 0;
      started <= 1'b0;
      last_tag_valid <= 1'b0;
    end else begin
      start_hist <= {start_hist[HIST-2:0], s_fs_start};
      if (s_fs_start) begin
        since_start <= 1;
        started <= 1'b1;
      end else if (since_start < EVENT_PERIOD * 4) begin
        since_start <= since_start + 1;
      end
      if (m_cand_valid) begin
        last_tag <= m_cand_tag;
        last_tag_valid <= 1'b1;
      end
    end
    tag_hist[0] <= s_fs_tag;
    for (int age = 1; age < HIST; age++) tag_hist[age] <= tag_hist[age-1];
  end

  // Cycles since the current event's start, 0 in its start cycle.
  wire [31:0] offset = s_fs_start ? 0 : since_start;

  // INPUT SCHEDULE
  start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start |-> !started || since_start >= EVENT_PERIOD)
  else $error("event starts %0d cycles after the previous one", since_start);

  stubs_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) s_fs_valid != '0 |-> started || s_fs_start)
  else $error("stub without an event");

  stubs_in_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) s_fs_valid != '0 |-> offset <= T_STUB_CLOSE)
  else $error("stub %0d cycles after the start", offset);

  good_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_good_valid == (started && !s_fs_start && since_start == T_CLOSE))
  else $error("good mask not at S_F + T_CLOSE");

  good_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_good_valid |-> s_good_tag == tag_hist[T_CLOSE-1])
  else $error("good mask tag %0d for event %0d", s_good_tag, tag_hist[T_CLOSE-1]);

  // OUTPUT
  out_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_valid == start_hist[T_CAND_READY-1])
  else $error("m_cand_valid not at S_F + T_CAND_READY");

  out_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |-> m_cand_tag == tag_hist[T_CAND_READY-1])
  else $error("candidate tag %0d, event tag %0d", m_cand_tag, tag_hist[T_CAND_READY-1]);

  out_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid && last_tag_valid |-> m_cand_tag == last_tag + 1'b1)
  else $error("candidate tag %0d after %0d", m_cand_tag, last_tag);

  out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |->
      int'(m_cand_count) <= N_CAND && (!m_cand_ovf || int'(m_cand_count) == N_CAND))
  else $error("count %0d with overflow %0d", m_cand_count, m_cand_ovf);

  records_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |-> !u_readout.u_window.busy_reg && !u_readout.u_window.build_valid_reg)
  else $error("records still being built at the output");

  // ARRAY
  // A stage is cleared by the marker of its page, so right after the marker has passed the
  // stage holds exactly the votes written with it.

  for (genvar stage = 0; stage < N_STAGE; stage++) begin : gen_stage
    wire start = u_array.gen_stage[stage].start_reg;
    wire page = u_array.gen_stage[stage].page_sel_reg;
    wire writing = start || u_array.gen_stage[stage].active_reg != '0;
    wire [STAGE_W-1:0] lower_vote = u_array.gen_stage[stage].lower_vote;
    wire [STAGE_W-1:0] upper_vote = u_array.gen_stage[stage].upper_vote;
    wire [STAGE_W-1:0] lower0 = u_array.gen_stage[stage].gen_page[0].lower_reg;
    wire [STAGE_W-1:0] upper0 = u_array.gen_stage[stage].gen_page[0].upper_reg;
    wire [STAGE_W-1:0] lower1 = u_array.gen_stage[stage].gen_page[1].lower_reg;
    wire [STAGE_W-1:0] upper1 = u_array.gen_stage[stage].gen_page[1].upper_reg;

    // Registered here rather than through $past, which Verilator 5.052 sampled after the
    // edge for these hierarchical references.
    logic start_q;
    logic page_q;
    logic [STAGE_W-1:0] lower_vote_q;
    logic [STAGE_W-1:0] upper_vote_q;

    always_ff @(posedge clk) begin
      start_q <= start;
      page_q <= page;
      lower_vote_q <= lower_vote;
      upper_vote_q <= upper_vote;
    end

    read_final :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_array.gen_stage[stage].read_page0_reg && writing && !page) &&
        !(u_array.gen_stage[stage].read_page1_reg && writing && page))
    else $error("stage %0d read while its page is written", stage);

    read_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_array.gen_stage[stage].read_page0_reg && u_array.gen_stage[stage].read_page1_reg))
    else $error("stage %0d read from both pages", stage);

    page_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_q |-> (page_q ? lower1 : lower0) == lower_vote_q &&
                    (page_q ? upper1 : upper0) == upper_vote_q)
    else $error("stage %0d not cleared by the event marker", stage);
  end

  read_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_readout.rd_en && u_readout.rd_pair == 0) == start_hist[READ_START-2])
  else $error("first pair not requested at S_F + %0d", READ_START - 1);

  // Stages are read one a cycle from the centre outward, and the last one in the same cycle in
  // both builds.
  logic read_q;
  logic [COL_W-2:0] read_pair_q;

  always_ff @(posedge clk) begin
    read_q <= u_readout.rd_en;
    read_pair_q <= u_readout.rd_pair;
  end

  read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_readout.rd_en && u_readout.rd_pair != 0 |->
      read_q && int'(u_readout.rd_pair) == int'(read_pair_q) + STAGE_PAIRS)
  else $error("pair %0d read after pair %0d", u_readout.rd_pair, read_pair_q);

  read_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_readout.rd_en && int'(u_readout.rd_pair) == N_COL_PAIR - STAGE_PAIRS) ==
      start_hist[READ_START-2+N_STAGE-1])
  else $error("last stage not requested at S_F + %0d", READ_START - 1 + N_STAGE - 1);

  good_outside_reads :
  assert property (@(posedge clk) disable iff (!rst_n) s_good_valid |-> !u_readout.rd_en)
  else $error("good mask changes during a read");

  // READOUT
  launch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_readout.launch |-> !u_readout.seq_active_reg)
  else $error("readout launched while the previous event is still read out");

  for (genvar pair = 0; pair < STAGE_PAIRS; pair++) begin : gen_pair
    wire [N_BIN-1:0] kept_lower = u_readout.kept_lower[pair*N_BIN+:N_BIN];
    wire [N_BIN-1:0] kept_upper = u_readout.kept_upper[pair*N_BIN+:N_BIN];

    kept_apart_lower :
    assert property (@(posedge clk) disable iff (!rst_n) (kept_lower & (kept_lower >> 1)) == '0)
    else $error("two adjacent kept cells in one column");

    kept_apart_upper :
    assert property (@(posedge clk) disable iff (!rst_n) (kept_upper & (kept_upper >> 1)) == '0)
    else $error("two adjacent kept cells in one column");
  end

  // RANKED STORE
  // Held items are in strictly increasing rank key: count down, then scan position, then bin.
  wire [N_CAND*ITEM_W-1:0] list = u_readout.u_rank.list_reg;
  wire [NCAND_W-1:0] held = u_readout.u_rank.at_least_reg[0+:NCAND_W];
  logic [N_CAND*KEY_W-1:0] key;

  for (genvar slot = 0; slot < N_CAND; slot++) begin : gen_slot
    wire [COL_W-1:0] col = list[slot*ITEM_W+CR_COL_LSB+:COL_W];
    wire [CELL_COUNT_W-1:0] count = list[slot*ITEM_W+CR_COUNT_LSB+:CELL_COUNT_W];
    wire [COL_W-1:0] position = COL_W'(int'(col) < N_COL / 2 ? 2 * (N_COL / 2 - 1 - int'(col)) :
        2 * (int'(col) - N_COL / 2) + 1);

    assign key[slot*KEY_W+:KEY_W] = {~count, position, list[slot*ITEM_W+CR_BIN_LSB+:BIN_W]};

    if (slot > 0) begin : gen_order
      rank_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot < int'(held) |-> key[(slot-1)*KEY_W+:KEY_W] < key[slot*KEY_W+:KEY_W])
      else $error("ranked items %0d and %0d out of order", slot - 1, slot);
    end
  end

  for (genvar level = 1; level < N_LAYER; level++) begin : gen_level
    rank_levels :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_readout.u_rank.at_least_reg[level*NCAND_W+:NCAND_W] <=
        u_readout.u_rank.at_least_reg[(level-1)*NCAND_W+:NCAND_W])
    else $error("rank level counts not ordered");
  end

  // Every kept cell of a stage is stored while there is room, and the total saturates one
  // past the store.
  wire [N_SRC-1:0] new_kept = u_readout.u_rank.c_kept_reg;
  wire [NCAND_W-1:0] total = u_readout.u_rank.total_reg;
  logic fill_q;
  int held_expect;
  int total_expect;

  always_ff @(posedge clk) begin
    fill_q <= u_readout.u_rank.c_valid_reg;
    if (u_readout.u_rank.c_valid_reg) begin
      held_expect  <= (u_readout.u_rank.c_first_reg ? 0 : int'(held)) + $countones(new_kept);
      total_expect <= (u_readout.u_rank.c_first_reg ? 0 : int'(total)) + $countones(new_kept);
    end
  end

  rank_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_q |-> int'(held) == (held_expect < N_CAND ? held_expect : N_CAND) &&
                 int'(total) == (total_expect < N_CAND + 1 ? total_expect : N_CAND + 1))
  else $error("store holds %0d of %0d kept cells, total %0d", held, held_expect, total);

  rank_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held) <= N_CAND)
  else $error("%0d ranked items held", held);

endmodule

bind mtf_ht mtf_ht_chk u_ht_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_fs_valid  (s_fs_valid),
    .s_fs_start  (s_fs_start),
    .s_fs_tag    (s_fs_tag),
    .s_good_valid(s_good_valid),
    .s_good_tag  (s_good_tag),
    .m_cand_valid(m_cand_valid),
    .m_cand_tag  (m_cand_tag),
    .m_cand_count(m_cand_count),
    .m_cand_ovf  (m_cand_ovf)
);
