// Ranked store of the kept Hough cells of one event, filled one wave stage per cycle.

module mtf_ht_rank (
    clk,
    rst_n,
    s_valid,
    s_first,
    s_last,
    s_pair,
    s_kept,
    s_odd,
    s_count,
    m_list,
    m_count,
    m_ovf,
    m_done
);

  `include "mtf_defs.vh"

`ifdef MTF_WIDE
  localparam integer STAGE_PAIRS = 2;  // column pairs per cycle
`else
  localparam integer STAGE_PAIRS = 1;
`endif
  localparam integer N_COL_PAIR = N_COL / 2;
  localparam integer PAIR_W = COL_W - 1;
  localparam integer CELL_COUNT_W = CR_WIN_LSB - CR_COUNT_LSB;
  localparam integer N_CLASS = N_LAYER;  // kept cells have a count of 1 to N_LAYER
  localparam integer ITEM_W = CR_WIN_LSB;  // {count, bin, col} as in the candidate record
  localparam integer N_SRC = STAGE_PAIRS * N_BIN;  // bin pairs of each column in scan order
  localparam integer HALF_SRC = N_BIN / 2;  // sources of one column
  localparam integer GROUP = 8 * STAGE_PAIRS;
  localparam integer N_GROUP = N_SRC / GROUP;
  localparam integer LOCAL_W = $clog2(GROUP);
  localparam integer GROUP_TOTAL_W = $clog2(GROUP + 1);
  localparam integer PREFIX_W = $clog2(N_SRC + 1);
  localparam integer SAT_W = NCAND_W;  // place counts, saturated at N_CAND
  localparam integer TARGET_W = SAT_W + 1;
  localparam [SAT_W-1:0] SAT_MAX = N_CAND[SAT_W-1:0];
  localparam [SAT_W-1:0] TOTAL_MAX = SAT_MAX + 1'b1;  // enough to tell an overflow
  localparam integer LOWER_BASE_INT = N_COL_PAIR - 1;
  localparam [COL_W-1:0] LOWER_BASE = LOWER_BASE_INT[COL_W-1:0];
  localparam [COL_W-1:0] UPPER_BASE = N_COL_PAIR[COL_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire s_valid;
  input wire s_first;
  input wire s_last;
  input wire [PAIR_W-1:0] s_pair;  // first pair of the stage
  input wire [N_SRC-1:0] s_kept;
  input wire [N_SRC-1:0] s_odd;  // the kept cell of a bin pair is the upper bin
  input wire [N_SRC*CELL_COUNT_W-1:0] s_count;
  output wire [N_CAND*ITEM_W-1:0] m_list;
  output wire [NCAND_W-1:0] m_count;
  output wire m_ovf;
  output reg m_done;

  function automatic [SAT_W-1:0] saturate;
    input [PREFIX_W:0] value;
    begin
      if (value > {{(PREFIX_W + 1 - SAT_W) {1'b0}}, SAT_MAX}) begin
        saturate = SAT_MAX;
      end else begin
        saturate = value[SAT_W-1:0];
      end
    end
  endfunction

  function automatic [CELL_COUNT_W-1:0] level_count;
    input [CELL_COUNT_W-1:0] level;
    begin
      level_count = level + 1'b1;
    end
  endfunction

  // LOCAL PREFIX
  // Each source learns how many kept sources of its own count precede it in its group.
  reg                                     a_valid_reg;
  reg                                     a_first_reg;
  reg                                     a_last_reg;
  reg [                       PAIR_W-1:0] a_pair_reg;
  reg [                        N_SRC-1:0] a_kept_reg;
  reg [                        N_SRC-1:0] a_odd_reg;
  reg [           N_SRC*CELL_COUNT_W-1:0] a_count_reg;
  reg [                N_SRC*LOCAL_W-1:0] a_local_reg;
  reg [N_CLASS*N_GROUP*GROUP_TOTAL_W-1:0] a_group_total_reg;

  reg [                N_SRC*LOCAL_W-1:0] local_prefix;
  reg [N_CLASS*N_GROUP*GROUP_TOTAL_W-1:0] group_total;

  always @* begin : local_prefixes
    integer source;
    integer other;
    integer group;
    integer level;
    reg [LOCAL_W-1:0] prefix;
    reg [GROUP_TOTAL_W-1:0] total;
    for (source = 0; source < N_SRC; source = source + 1) begin
      prefix = {LOCAL_W{1'b0}};
      for (other = source - source % GROUP; other < source; other = other + 1) begin
        if (s_kept[other] && s_count[other*CELL_COUNT_W+:CELL_COUNT_W] ==
            s_count[source*CELL_COUNT_W+:CELL_COUNT_W]) begin
          prefix = prefix + 1'b1;
        end
      end
      local_prefix[source*LOCAL_W+:LOCAL_W] = prefix;
    end
    for (level = 0; level < N_CLASS; level = level + 1) begin
      for (group = 0; group < N_GROUP; group = group + 1) begin
        total = {GROUP_TOTAL_W{1'b0}};
        for (other = group * GROUP; other < (group + 1) * GROUP; other = other + 1) begin
          if (s_kept[other] && s_count[other*CELL_COUNT_W+:CELL_COUNT_W] == level_count(
                  level[CELL_COUNT_W-1:0]
              )) begin
            total = total + 1'b1;
          end
        end
        group_total[(level*N_GROUP+group)*GROUP_TOTAL_W+:GROUP_TOTAL_W] = total;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    a_first_reg       <= s_first;
    a_last_reg        <= s_last;
    a_pair_reg        <= s_pair;
    a_kept_reg        <= s_kept;
    a_odd_reg         <= s_odd;
    a_count_reg       <= s_count;
    a_local_reg       <= local_prefix;
    a_group_total_reg <= group_total;
  end

  // GROUP PREFIX
  reg                          b_valid_reg;
  reg                          b_first_reg;
  reg                          b_last_reg;
  reg [            PAIR_W-1:0] b_pair_reg;
  reg [             N_SRC-1:0] b_kept_reg;
  reg [             N_SRC-1:0] b_odd_reg;
  reg [N_SRC*CELL_COUNT_W-1:0] b_count_reg;
  reg [       N_SRC*SAT_W-1:0] b_prefix_reg;
  reg [  N_CLASS*PREFIX_W-1:0] b_class_total_reg;

  reg [       N_SRC*SAT_W-1:0] source_prefix;
  reg [  N_CLASS*PREFIX_W-1:0] class_total;

  always @* begin : group_prefixes
    integer source;
    integer group;
    integer level;
    reg [PREFIX_W-1:0] running;
    reg [PREFIX_W:0] prefix;
    reg [N_CLASS*N_GROUP*PREFIX_W-1:0] group_prefix;
    for (level = 0; level < N_CLASS; level = level + 1) begin
      running = {PREFIX_W{1'b0}};
      for (group = 0; group < N_GROUP; group = group + 1) begin
        group_prefix[(level*N_GROUP+group)*PREFIX_W+:PREFIX_W] = running;
        running = running + {
          {(PREFIX_W - GROUP_TOTAL_W) {1'b0}},
          a_group_total_reg[(level*N_GROUP+group)*GROUP_TOTAL_W+:GROUP_TOTAL_W]
        };
      end
      class_total[level*PREFIX_W+:PREFIX_W] = running;
    end
    prefix = {(PREFIX_W + 1) {1'b0}};
    for (source = 0; source < N_SRC; source = source + 1) begin
      source_prefix[source*SAT_W+:SAT_W] = {SAT_W{1'b0}};
      for (level = 0; level < N_CLASS; level = level + 1) begin
        if (a_count_reg[source*CELL_COUNT_W+:CELL_COUNT_W] == level_count(
                level[CELL_COUNT_W-1:0]
            )) begin
          prefix = {1'b0, group_prefix[(level*N_GROUP+source/GROUP)*PREFIX_W+:PREFIX_W]} +
              {{(PREFIX_W + 1 - LOCAL_W) {1'b0}}, a_local_reg[source*LOCAL_W+:LOCAL_W]};
          source_prefix[source*SAT_W+:SAT_W] = saturate(prefix);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    b_first_reg       <= a_first_reg;
    b_last_reg        <= a_last_reg;
    b_pair_reg        <= a_pair_reg;
    b_kept_reg        <= a_kept_reg;
    b_odd_reg         <= a_odd_reg;
    b_count_reg       <= a_count_reg;
    b_prefix_reg      <= source_prefix;
    b_class_total_reg <= class_total;
  end

  // CLASS OFFSETS
  // New cells of a count go after every new cell of a greater count.
  reg                          c_valid_reg;
  reg                          c_first_reg;
  reg                          c_last_reg;
  reg [            PAIR_W-1:0] c_pair_reg;
  reg [             N_SRC-1:0] c_kept_reg;
  reg [             N_SRC-1:0] c_odd_reg;
  reg [N_SRC*CELL_COUNT_W-1:0] c_count_reg;
  reg [       N_SRC*SAT_W-1:0] c_offset_reg;
  reg [     N_CLASS*SAT_W-1:0] c_new_at_least_reg;  // new cells with a count >= level
  reg [             SAT_W-1:0] c_new_total_reg;

  reg [       N_SRC*SAT_W-1:0] source_offset;
  reg [     N_CLASS*SAT_W-1:0] new_at_least;
  reg [             SAT_W-1:0] new_total;

  always @* begin : class_offsets
    integer source;
    integer level;
    reg [PREFIX_W:0] sum;
    reg [PREFIX_W:0] offset;
    reg [SAT_W-1:0] above;
    sum = {(PREFIX_W + 1) {1'b0}};
    for (level = N_CLASS - 1; level >= 0; level = level - 1) begin
      sum = sum + {1'b0, b_class_total_reg[level*PREFIX_W+:PREFIX_W]};
      new_at_least[level*SAT_W+:SAT_W] = saturate(sum);
    end
    if (sum > {{(PREFIX_W + 1 - SAT_W) {1'b0}}, TOTAL_MAX}) begin
      new_total = TOTAL_MAX;
    end else begin
      new_total = sum[SAT_W-1:0];
    end
    for (source = 0; source < N_SRC; source = source + 1) begin
      above = {SAT_W{1'b0}};
      for (level = 0; level < N_CLASS - 1; level = level + 1) begin
        if (b_count_reg[source*CELL_COUNT_W+:CELL_COUNT_W] == level_count(
                level[CELL_COUNT_W-1:0]
            )) begin
          above = new_at_least[(level+1)*SAT_W+:SAT_W];
        end
      end
      offset = {{(PREFIX_W + 1 - SAT_W) {1'b0}}, b_prefix_reg[source*SAT_W+:SAT_W]} +
          {{(PREFIX_W + 1 - SAT_W) {1'b0}}, above};
      source_offset[source*SAT_W+:SAT_W] = saturate(offset);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    c_first_reg        <= b_first_reg;
    c_last_reg         <= b_last_reg;
    c_pair_reg         <= b_pair_reg;
    c_kept_reg         <= b_kept_reg;
    c_odd_reg          <= b_odd_reg;
    c_count_reg        <= b_count_reg;
    c_offset_reg       <= source_offset;
    c_new_at_least_reg <= new_at_least;
    c_new_total_reg    <= new_total;
  end

  // PLACE
  // Every place of the list takes at most one item: an old item moved down past the new cells
  // of greater count, or a new cell. Items pushed past N_CAND are dropped. Each place is an
  // AND-OR select of the sources (64, or 128 in the wide build) and 24 held items.
  reg [N_CAND*ITEM_W-1:0] list_reg;
  reg [N_CLASS*SAT_W-1:0] at_least_reg;  // items held with a count >= level
  reg [        SAT_W-1:0] total_reg;  // kept cells of the event, saturated at N_CAND + 1

  reg [N_CAND*ITEM_W-1:0] list_next;
  reg [N_CLASS*SAT_W-1:0] at_least_next;
  reg [        SAT_W-1:0] total_next;

  always @* begin : place_items
    integer source;
    integer slot;
    integer place;
    integer level;
    reg [N_CLASS*SAT_W-1:0] held;
    reg [SAT_W-1:0] held_total;
    reg [SAT_W:0] total_sum;
    reg [PREFIX_W:0] level_sum;
    reg [TARGET_W-1:0] target;
    reg [SAT_W-1:0] shift;
    reg [ITEM_W-1:0] item;
    reg [CELL_COUNT_W-1:0] count;

    held       = c_first_reg ? {(N_CLASS * SAT_W) {1'b0}} : at_least_reg;
    held_total = c_first_reg ? {SAT_W{1'b0}} : total_reg;
    list_next  = {(N_CAND * ITEM_W) {1'b0}};

    for (source = 0; source < N_SRC; source = source + 1) begin
      count  = c_count_reg[source*CELL_COUNT_W+:CELL_COUNT_W];
      target = {1'b0, c_offset_reg[source*SAT_W+:SAT_W]};
      for (level = 0; level < N_CLASS; level = level + 1) begin
        if (count == level_count(level[CELL_COUNT_W-1:0])) begin
          target = target + {1'b0, held[level*SAT_W+:SAT_W]};
        end
      end
      item = {ITEM_W{1'b0}};
      item[CR_COUNT_LSB+:CELL_COUNT_W] = count;
      // Bit BIN_W - 1 of a source picks the half, and the bits above it the pair in the stage.
      if (source % N_BIN < HALF_SRC) begin
        item[CR_COL_LSB+:COL_W] = LOWER_BASE - {1'b0, c_pair_reg} - source[BIN_W+:COL_W];
        item[CR_BIN_LSB+:BIN_W] = {source[BIN_W-2:0], c_odd_reg[source]};
      end else begin
        item[CR_COL_LSB+:COL_W] = UPPER_BASE + {1'b0, c_pair_reg} + source[BIN_W+:COL_W];
        item[CR_BIN_LSB+:BIN_W] = {source[BIN_W-2:0], c_odd_reg[source]};
      end
      for (place = 0; place < N_CAND; place = place + 1) begin
        if (c_kept_reg[source] && target == place[TARGET_W-1:0]) begin
          list_next[place*ITEM_W+:ITEM_W] = list_next[place*ITEM_W+:ITEM_W] | item;
        end
      end
    end

    for (slot = 0; slot < N_CAND; slot = slot + 1) begin
      count = list_reg[slot*ITEM_W+CR_COUNT_LSB+:CELL_COUNT_W];
      shift = {SAT_W{1'b0}};
      for (level = 0; level < N_CLASS - 1; level = level + 1) begin
        if (count == level_count(level[CELL_COUNT_W-1:0])) begin
          shift = c_new_at_least_reg[(level+1)*SAT_W+:SAT_W];
        end
      end
      target = {1'b0, slot[SAT_W-1:0]} + {1'b0, shift};
      for (place = 0; place < N_CAND; place = place + 1) begin
        if (slot[SAT_W-1:0] < held[0+:SAT_W] && target == place[TARGET_W-1:0]) begin
          list_next[place*ITEM_W+:ITEM_W] = list_next[place*ITEM_W+:ITEM_W] |
              list_reg[slot*ITEM_W+:ITEM_W];
        end
      end
    end

    for (level = 0; level < N_CLASS; level = level + 1) begin
      level_sum = {{(PREFIX_W + 1 - SAT_W) {1'b0}}, held[level*SAT_W+:SAT_W]} +
          {{(PREFIX_W + 1 - SAT_W) {1'b0}}, c_new_at_least_reg[level*SAT_W+:SAT_W]};
      at_least_next[level*SAT_W+:SAT_W] = saturate(level_sum);
    end
    total_sum = {1'b0, held_total} + {1'b0, c_new_total_reg};
    if (total_sum > {1'b0, TOTAL_MAX}) begin
      total_next = TOTAL_MAX;
    end else begin
      total_next = total_sum[SAT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      at_least_reg <= {(N_CLASS * SAT_W) {1'b0}};
      total_reg    <= {SAT_W{1'b0}};
      m_done       <= 1'b0;
    end else begin
      if (c_valid_reg) begin
        at_least_reg <= at_least_next;
        total_reg    <= total_next;
      end
      m_done <= c_valid_reg && c_last_reg;
    end
  end

  always @(posedge clk) begin
    if (c_valid_reg) begin
      list_reg <= list_next;
    end
  end

  assign m_list  = list_reg;
  assign m_count = at_least_reg[0+:SAT_W];
  assign m_ovf   = total_reg > SAT_MAX;

endmodule
