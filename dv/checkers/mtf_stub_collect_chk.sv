// Bound assertions for the stub collector: input schedule, list bounds, marker, stream and tag order.

module mtf_stub_collect_chk (
    clk,
    rst_n,
    s_cand_valid,
    s_cand_tag,
    s_cand_count,
    s_rp_valid,
    s_rp_slot,
    s_rp_start,
    s_rp_tag,
    cand_entry,
    m_cl_valid,
    m_cl_tag,
    m_cl_rank,
    m_cl_nstub,
    m_cl_list,
    m_cev_valid,
    m_cev_tag,
    m_cev_flags,
    stat_list_full_valid,
    stat_list_full_count
);

  `include "mtf_defs.vh"

  localparam integer LAYER_COUNT_W = CR_WIN_LSB - CR_COUNT_LSB;
  localparam integer LIST_COUNT_W = NLIST_W / N_LAYER;
  localparam integer ENTRY_NSTUB_LSB = COL_W + BIN_W + LAYER_COUNT_W;
  localparam integer ENTRY_W = ENTRY_NSTUB_LSB + NLIST_W + LIST_W;
  localparam integer REPLAY_DELAY = T_REPLAY - T_CAND_READY;
  localparam integer MARKER_DELAY = T_LIST_DONE - 1 - T_CAND_READY;
  localparam integer HIST = 64;

  input logic clk;
  input logic rst_n;
  input logic s_cand_valid;
  input logic [TAG_W-1:0] s_cand_tag;
  input logic [NCAND_W-1:0] s_cand_count;
  input logic [N_LANE-1:0] s_rp_valid;
  input logic [SLOT_W-1:0] s_rp_slot;
  input logic s_rp_start;
  input logic [TAG_W-1:0] s_rp_tag;
  input logic [N_CAND*ENTRY_W-1:0] cand_entry;
  input logic m_cl_valid;
  input logic [TAG_W-1:0] m_cl_tag;
  input logic [RANK_W-1:0] m_cl_rank;
  input logic [NLIST_W-1:0] m_cl_nstub;
  input logic [LIST_W-1:0] m_cl_list;
  input logic m_cev_valid;
  input logic [TAG_W-1:0] m_cev_tag;
  input logic [EVF_W-1:0] m_cev_flags;
  input logic stat_list_full_valid;
  input logic [15:0] stat_list_full_count;

  // CYCLES SINCE RESET
  int unsigned age;
  always_ff @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < HIST) age <= age + 1;
  end

  // INPUT SCHEDULE
  int unsigned since_cand;
  int unsigned since_start;
  logic seen_cand;
  logic seen_start;
  logic [TAG_W-1:0] cand_tag_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_cand   <= 1'b0;
      seen_start  <= 1'b0;
      since_cand  <= 0;
      since_start <= 0;
    end else begin
      if (s_cand_valid) begin
        seen_cand  <= 1'b1;
        since_cand <= 1;
        cand_tag_q <= s_cand_tag;
      end else if (since_cand < HIST) begin
        since_cand <= since_cand + 1;
      end
      if (s_rp_start) begin
        seen_start  <= 1'b1;
        since_start <= 1;
      end else if (since_start < HIST) begin
        since_start <= since_start + 1;
      end
    end
  end

  a_cand_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cand_valid && seen_cand |-> since_cand >= EVENT_PERIOD);
  a_cand_count :
  assert property (@(posedge clk) disable iff (!rst_n) s_cand_valid |-> int'(s_cand_count) <= N_CAND);
  a_replay_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (age > REPLAY_DELAY) |-> (s_rp_start == $past(
      s_cand_valid, REPLAY_DELAY
  )));
  a_replay_tag :
  assert property (@(posedge clk) disable iff (!rst_n) s_rp_start |-> s_rp_tag == cand_tag_q);
  a_replay_slot :
  assert property (@(posedge clk) disable iff (!rst_n) s_rp_start |-> s_rp_slot == 0);
  a_replay_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_rp_valid != 0) && !s_rp_start |->
      seen_start && since_start < N_STUB && int'(s_rp_slot) == since_start);

  // LIST BOUNDS
  logic counts_ok;
  logic stream_counts_ok;
  logic tail_zero;
  always_comb begin
    counts_ok = 1'b1;
    stream_counts_ok = 1'b1;
    tail_zero = 1'b1;
    for (int cand = 0; cand < N_CAND; cand++) begin
      for (int layer = 0; layer < N_LAYER; layer++) begin
        if (int'(cand_entry[cand*ENTRY_W+ENTRY_NSTUB_LSB+layer*LIST_COUNT_W+:LIST_COUNT_W]) > N_LIST) begin
          counts_ok = 1'b0;
        end
      end
    end
    for (int layer = 0; layer < N_LAYER; layer++) begin
      if (int'(m_cl_nstub[layer*LIST_COUNT_W+:LIST_COUNT_W]) > N_LIST) stream_counts_ok = 1'b0;
      for (int entry = 0; entry < N_LIST; entry++) begin
        if (entry >= int'(m_cl_nstub[layer*LIST_COUNT_W+:LIST_COUNT_W]) &&
            m_cl_list[(layer*N_LIST+entry)*LSTUB_W+:LSTUB_W] != 0) begin
          tail_zero = 1'b0;
        end
      end
    end
  end

  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok);
  a_stream_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_cl_valid |-> stream_counts_ok);
  a_stream_list_tail :
  assert property (@(posedge clk) disable iff (!rst_n) m_cl_valid |-> tail_zero);

  // MARKER FOR EVERY EVENT
  logic [MARKER_DELAY:1] cand_hist;
  logic [TAG_W-1:0] tag_hist[1:MARKER_DELAY];
  logic [NCAND_W-1:0] count_hist[1:MARKER_DELAY];
  always_ff @(posedge clk) begin
    cand_hist <= {cand_hist[MARKER_DELAY-1:1], s_cand_valid};
    tag_hist[1] <= s_cand_tag;
    count_hist[1] <= s_cand_count;
    for (int delay = 2; delay <= MARKER_DELAY; delay++) begin
      tag_hist[delay]   <= tag_hist[delay-1];
      count_hist[delay] <= count_hist[delay-1];
    end
  end

  a_marker_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (age > MARKER_DELAY) |-> (m_cev_valid == cand_hist[MARKER_DELAY]));
  a_marker_early :
  assert property (@(posedge clk) disable iff (!rst_n) (age <= MARKER_DELAY) |-> !m_cev_valid);
  a_marker_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cev_valid |-> m_cev_tag == tag_hist[MARKER_DELAY]);
  a_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cev_valid |-> m_cev_flags[EVF_NCAND_LSB+:NCAND_W] == count_hist[MARKER_DELAY]);
  a_marker_fit_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cev_valid |-> !m_cev_flags[EVF_FIT_DROP_BIT]);

  // REFUSED COUNT, ONCE PER EVENT
  a_stat_once :
  assert property (@(posedge clk) disable iff (!rst_n) (age > 1) |-> (stat_list_full_valid == $past(
      m_cev_valid
  )));
  a_stat_flag :
  assert property (@(posedge clk) disable iff (!rst_n) stat_list_full_valid && (age > 1) |-> $past(
      m_cev_flags[EVF_LIST_FULL_BIT]
  ) == (stat_list_full_count != 0));

  // CANDIDATE STREAM
  logic [TAG_W-1:0] marker_tag_q;
  logic marker_seen;
  int unsigned stream_left;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_seen <= 1'b0;
      stream_left <= 0;
    end else begin
      if (m_cev_valid) begin
        marker_seen  <= 1'b1;
        marker_tag_q <= m_cev_tag;
        stream_left  <= int'(m_cev_flags[EVF_NCAND_LSB+:NCAND_W]);
      end else if (m_cl_valid && stream_left != 0) begin
        stream_left <= stream_left - 1;
      end
    end
  end

  a_stream_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cl_valid |-> marker_seen && !m_cev_valid && stream_left != 0 &&
      m_cl_tag == marker_tag_q);
  a_stream_first :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      m_cev_valid
  ) && (age > 1) |-> (m_cl_valid == ($past(
      m_cev_flags[EVF_NCAND_LSB+:NCAND_W]
  ) != 0)) && (!m_cl_valid || m_cl_rank == 0));
  a_stream_rank :
  assert property (@(posedge clk) disable iff (!rst_n) m_cl_valid && m_cl_rank != 0 |-> $past(
      m_cl_valid
  ) && m_cl_rank == $past(
      m_cl_rank
  ) + 1);
  a_stream_complete :
  assert property (@(posedge clk) disable iff (!rst_n) m_cev_valid |-> stream_left == 0);

  // TAG ORDER
  logic [TAG_W-1:0] last_tag_q;
  logic last_tag_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_tag_seen <= 1'b0;
    end else if (m_cev_valid) begin
      last_tag_seen <= 1'b1;
      last_tag_q <= m_cev_tag;
    end
  end

  a_marker_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cev_valid && last_tag_seen |-> m_cev_tag == last_tag_q + 1'b1);

endmodule

bind mtf_stub_collect mtf_stub_collect_chk u_mtf_stub_collect_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_cand_valid        (s_cand_valid),
    .s_cand_tag          (s_cand_tag),
    .s_cand_count        (s_cand_count),
    .s_rp_valid          (s_rp_valid),
    .s_rp_slot           (s_rp_slot),
    .s_rp_start          (s_rp_start),
    .s_rp_tag            (s_rp_tag),
    .cand_entry          (cand_entry),
    .m_cl_valid          (m_cl_valid),
    .m_cl_tag            (m_cl_tag),
    .m_cl_rank           (m_cl_rank),
    .m_cl_nstub          (m_cl_nstub),
    .m_cl_list           (m_cl_list),
    .m_cev_valid         (m_cev_valid),
    .m_cev_tag           (m_cev_tag),
    .m_cev_flags         (m_cev_flags),
    .stat_list_full_valid(stat_list_full_valid),
    .stat_list_full_count(stat_list_full_count)
);
