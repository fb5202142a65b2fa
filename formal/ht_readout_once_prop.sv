// Formal wrapper for mtf_ht: one candidate set per event, on time, with no cell twice.

module ht_readout_once_prop (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_stub,
    s_fs_start,
    s_fs_tag,
    s_good_valid,
    s_good_tag,
    s_good_mask,
    cfg_ht_thresh,
    cfg_r_nom,
    cfg_ht_kr,
    cfg_collect_margin
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_fs_valid;
  input logic [N_LANE*FSTUB_W-1:0] s_fs_stub;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic s_good_valid;
  input logic [TAG_W-1:0] s_good_tag;
  input logic [N_LANE-1:0] s_good_mask;
  input logic [2:0] cfg_ht_thresh;
  input logic [N_LAYER*R_W-1:0] cfg_r_nom;
  input logic [HT_KR_W-1:0] cfg_ht_kr;
  input logic [WIN16_W-1:0] cfg_collect_margin;

  logic m_cand_valid;
  logic [TAG_W-1:0] m_cand_tag;
  logic [NCAND_W-1:0] m_cand_count;
  logic m_cand_ovf;
  logic [N_CAND*CREC_W-1:0] m_cand_data;

  mtf_ht u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_fs_valid        (s_fs_valid),
      .s_fs_stub         (s_fs_stub),
      .s_fs_start        (s_fs_start),
      .s_fs_tag          (s_fs_tag),
      .s_good_valid      (s_good_valid),
      .s_good_tag        (s_good_tag),
      .s_good_mask       (s_good_mask),
      .cfg_ht_thresh     (cfg_ht_thresh),
      .cfg_r_nom         (cfg_r_nom),
      .cfg_ht_kr         (cfg_ht_kr),
      .cfg_collect_margin(cfg_collect_margin),
      .m_cand_valid      (m_cand_valid),
      .m_cand_tag        (m_cand_tag),
      .m_cand_count      (m_cand_count),
      .m_cand_ovf        (m_cand_ovf),
      .m_cand_data       (m_cand_data)
  );

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // INPUT SCHEDULE
  // Starts at least a slot apart with consecutive tags, stubs inside the
  // stub window, the good-lane mask at S_F + T_CLOSE and a fixed threshold
  // in its legal range.
  logic started_reg;
  logic [AGE_W-1:0] since_start_reg;
  logic [TAG_W-1:0] start_tag_reg;
  logic [AGE_W-1:0] offset;
  logic [2:0] thresh_reg;

  assign offset = s_fs_start ? '0 : since_start_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      since_start_reg <= '0;
    end else if (s_fs_start) begin
      started_reg <= 1'b1;
      since_start_reg <= AGE_W'(1);
      start_tag_reg <= s_fs_tag;
    end else if (since_start_reg != '1) begin
      since_start_reg <= since_start_reg + 1'b1;
    end
    thresh_reg <= cfg_ht_thresh;
  end

  always_comb begin
    if (rst_n) begin
      assume (!(s_fs_start && started_reg && since_start_reg < AGE_W'(EVENT_PERIOD)));
      assume (!(s_fs_start && started_reg) || s_fs_tag == start_tag_reg + 1'b1);
      assume (s_fs_valid == '0 || ((s_fs_start || started_reg) && offset <= AGE_W'(T_STUB_CLOSE)));
      assume (s_good_valid == (started_reg && !s_fs_start && since_start_reg == AGE_W'(T_CLOSE)));
      assume (!s_good_valid || s_good_tag == start_tag_reg);
      assume (cfg_ht_thresh >= 3'd1 && cfg_ht_thresh <= 3'd6);
    end
    if (!init_reg) assume (cfg_ht_thresh == thresh_reg);
  end

  // ONE SET PER EVENT, ON TIME AND IN ORDER
  logic [T_CAND_READY:1] start_hist_reg;
  logic [T_CAND_READY:1][TAG_W-1:0] tag_hist_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_hist_reg <= '0;
    end else begin
      start_hist_reg <= {start_hist_reg[T_CAND_READY-1:1], s_fs_start};
    end
    tag_hist_reg <= {tag_hist_reg[T_CAND_READY-1:1], s_fs_tag};
  end

  set_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_valid == start_hist_reg[T_CAND_READY]);
  set_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_cand_valid || m_cand_tag == tag_hist_reg[T_CAND_READY]);
  set_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_cand_valid || (m_cand_count <= NCAND_W'(N_CAND) &&
                        (!m_cand_ovf || m_cand_count == NCAND_W'(N_CAND))));

  // NO CELL TWICE
  // Every pair of records below the count holds two different cells.
  for (genvar first = 0; first < N_CAND; first++) begin : g_first
    for (genvar second = first + 1; second < N_CAND; second++) begin : g_second
      logic [COL_W+BIN_W-1:0] first_cell;
      logic [COL_W+BIN_W-1:0] second_cell;

      assign first_cell  = m_cand_data[first*CREC_W+CR_COL_LSB+:COL_W+BIN_W];
      assign second_cell = m_cand_data[second*CREC_W+CR_COL_LSB+:COL_W+BIN_W];

      cell_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(m_cand_valid && m_cand_count > NCAND_W'(second)) || first_cell != second_cell);
    end
  end

  // INDUCTION INVARIANTS
  // Internal state: the event marker of mtf_ht_array, the launch counter
  // and the readout sequencer of mtf_ht_readout follow the start history.
  // The script cuts the cell masks between the array and the readout, so
  // every read returns free masks. A set is built from the reads of its own
  // event, which lie within the induction depth before the set leaves, so
  // the data path needs no invariant.
  localparam integer EVT_AGE = 1;  // start to the array's event marker
  localparam integer WAIT_FIRST = EVT_AGE + 1;
  localparam integer LAUNCH_AGE = T_STUB_CLOSE + 1;
  localparam integer SEQ_FIRST = LAUNCH_AGE + 1;
  localparam integer SEQ_LAST = T_CAND_READY - 1;

  logic waiting;
  logic reading;

  always_comb begin
    waiting = 1'b0;
    reading = 1'b0;
    for (int age = WAIT_FIRST; age <= LAUNCH_AGE; age++) waiting = waiting || start_hist_reg[age];
    for (int age = SEQ_FIRST; age <= SEQ_LAST; age++) reading = reading || start_hist_reg[age];
  end

  inv_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_array.in_start_reg == start_hist_reg[EVT_AGE] &&
      (!started_reg || u_dut.u_array.in_tag_reg == start_tag_reg));
  inv_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.u_readout.wait_active_reg == waiting);
  inv_reading :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.u_readout.seq_active_reg == reading);
  inv_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_reg ? since_start_reg != '0 : start_hist_reg == '0);
  inv_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_reg && since_start_reg <= AGE_W'(T_CAND_READY)) ||
      (start_hist_reg[since_start_reg] && tag_hist_reg[since_start_reg] == start_tag_reg));

  for (genvar age = 1; age <= T_CAND_READY; age++) begin : g_age
    inv_since :
    assert property (@(posedge clk) disable iff (!rst_n)
        !start_hist_reg[age] || (started_reg && since_start_reg <= AGE_W'(age)));
    for (
        genvar later = age + 1; later <= T_CAND_READY && later < age + EVENT_PERIOD; later++
    ) begin : g_apart
      inv_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(start_hist_reg[age] && start_hist_reg[later]));
    end
    if (age >= WAIT_FIRST && age <= LAUNCH_AGE) begin : g_wait
      inv_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          !start_hist_reg[age] || (u_dut.u_readout.wait_count_reg == 6'(age) &&
                                   u_dut.u_readout.wait_tag_reg == tag_hist_reg[age]));
    end
    if (age >= SEQ_FIRST && age <= SEQ_LAST) begin : g_seq
      inv_seq :
      assert property (@(posedge clk) disable iff (!rst_n)
          !start_hist_reg[age] || (u_dut.u_readout.seq_step_reg == 6'(age - SEQ_FIRST) &&
                                   u_dut.u_readout.seq_tag_reg == tag_hist_reg[age]));
    end
  end

endmodule
